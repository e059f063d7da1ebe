// Bank stamps of the shared descriptor queue, and the pop and copy rule of its users that its
// formal proof assumes
module hv_desc_queue_formal_checker
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              desc_accept,
    input logic [BANK_W-1:0] active,
    input logic [ BANKS-1:0] in_use,
    input logic              queue_full,
    input logic              head_valid,
    input logic [BANK_W-1:0] head_stamp,
    input logic              pop,
    input logic              copied,
    input logic [BANK_W-1:0] copied_stamp
);

  // Descriptors popped and not yet copied, as in the proof
  localparam int unsigned IN_FLIGHT = 2;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Stamps of the descriptors queued, and of those popped and not yet copied
  logic [BANK_W-1:0] queued[$];
  logic [BANK_W-1:0] in_flight[$];
  logic [BANKS-1:0] stamped;
  logic flight_valid;
  logic [BANK_W-1:0] flight_front;
  int unsigned flight_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued.delete();
      in_flight.delete();
    end else begin
      if (copied && in_flight.size() != 0) void'(in_flight.pop_front());
      if (pop && queued.size() != 0) in_flight.push_back(queued.pop_front());
      if (desc_accept) queued.push_back(active);
    end
  end

  always_comb begin
    stamped = '0;
    foreach (queued[index]) stamped[queued[index]] = 1'b1;
    foreach (in_flight[index]) stamped[in_flight[index]] = 1'b1;
    flight_count = in_flight.size();
    flight_valid = flight_count != 0;
    flight_front = flight_valid ? in_flight[0] : '0;
  end

  // Users' rule
  pop_has_descriptor :
  assert property (pop |-> head_valid)
  else $error("descriptor queue popped while empty");

  pop_in_order :
  assert property (pop |-> queued.size() != 0 && head_stamp == queued[0])
  else $error("queue head stamp %0d is not the oldest stamp", $sampled(head_stamp));

  copy_in_order :
  assert property (copied |-> flight_valid && copied_stamp == flight_front)
  else
    $error(
        "profile copied from bank %0d, oldest popped stamp %0d",
        $sampled(
            copied_stamp
        ),
        $sampled(
            flight_front
        )
    );

  in_flight_limit :
  assert property (flight_count <= IN_FLIGHT)
  else $error("%0d descriptors popped and not copied", flight_count);

  // Stamps
  no_overflow :
  assert property (desc_accept |-> !queue_full)
  else $error("descriptor accepted into a full queue");

  stamp_holds_bank :
  assert property ((stamped & ~in_use) == '0)
  else $error("bank stamped by a queued or prepared descriptor is not in use");

  for (genvar b = 0; b < BANKS; b++) begin : g_stamp
    stamp_of_active_bank :
    assert property ($rose(in_use[b]) && $past(rst_n) |-> $past(active) == BANK_W'(b))
    else $error("bank %0d came into use while inactive", b);
  end

endmodule
