// Descriptor order, queue room and bank stamps of the encoder descriptor queue, as in its formal
// proof
module hv_enc_desc_formal_checker
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   desc_accept,
    input logic [      TAG_W-1:0] descriptor_tag,
    input logic [FRAME_LEN_W-1:0] descriptor_length,
    input logic [     BANK_W-1:0] active,
    input logic [      BANKS-1:0] in_use,
    input logic                   queue_full,
    input logic                   record_push,
    input logic                   record_full,
    input logic                   lookup_valid,
    input logic [     BANK_W-1:0] lookup_stamp,
    input logic                   record_pop,
    input logic                   record_error,
    input logic [      TAG_W-1:0] record_tag,
    input logic [FRAME_LEN_W-1:0] record_length
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FRAME_LEN_W-1:0] length;
  } accepted_t;

  // Descriptors accepted and not yet popped as records, and stamps not yet looked up
  accepted_t accepted[$];
  logic [BANK_W-1:0] stamps[$];
  logic front_valid;
  accepted_t front;
  logic [BANKS-1:0] stamped;
  logic stamp_front_valid;
  logic [BANK_W-1:0] stamp_front;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted.delete();
      stamps.delete();
    end else begin
      if (record_pop && accepted.size() != 0) void'(accepted.pop_front());
      if (lookup_valid && stamps.size() != 0) void'(stamps.pop_front());
      if (desc_accept) begin
        accepted.push_back('{tag: descriptor_tag, length: descriptor_length});
        stamps.push_back(active);
      end
    end

    front_valid <= accepted.size() != 0;
    front <= accepted.size() != 0 ? accepted[0] : '0;
    stamp_front_valid <= stamps.size() != 0;
    stamp_front <= stamps.size() != 0 ? stamps[0] : '0;
    stamped <= '0;
    foreach (stamps[index]) stamped[stamps[index]] <= 1'b1;
  end

  // Queue room
  descriptor_queue_no_overflow :
  assert property (desc_accept |-> !queue_full)
  else $error("descriptor accepted into a full queue");

  record_queue_no_overflow :
  assert property (record_push |-> !record_full)
  else $error("record pushed into a full record queue");

  // Exactly one record per descriptor, in order
  record_of_descriptor :
  assert property (record_pop |-> front_valid && record_tag == front.tag)
  else $error("record tag %h, oldest descriptor tag %h", $sampled(record_tag), $sampled(front.tag));

  bad_length_refused :
  assert property (record_pop && (front.length < FRAME_LEN_W'(MIN_FRAME)
      || front.length > FRAME_LEN_W'(MAX_FRAME)) |-> record_error)
  else $error("record of a descriptor with length %0d not refused", $sampled(front.length));

  length_kept :
  assert property (record_pop && !record_error |-> record_length == front.length)
  else
    $error(
        "record length %0d, descriptor length %0d", $sampled(record_length), $sampled(front.length)
    );

  // Stamps
  lookup_of_stamp :
  assert property (lookup_valid |-> stamp_front_valid && lookup_stamp == stamp_front)
  else $error("lookup of bank %0d out of stamp order", $sampled(lookup_stamp));

  stamp_holds_bank :
  assert property ((stamped & ~in_use) == '0)
  else $error("bank stamped by a waiting descriptor is not in use");

  for (genvar b = 0; b < BANKS; b++) begin : g_stamp
    stamp_of_active_bank :
    assert property ($rose(in_use[b]) && $past(rst_n) |-> $past(active) == BANK_W'(b))
    else $error("bank %0d came into use while inactive", b);
  end

endmodule
