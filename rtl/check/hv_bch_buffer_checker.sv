// Assertions bound to hv_bch_buffer
module hv_bch_buffer_checker
  import hv_bch_pkg::*;
#(
    localparam int unsigned STORED_W = $clog2(BUFFER_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic words_valid,
    input logic words_ready,
    input logic words_last,

    input logic search_valid,
    input logic search_last,
    input logic search_start_ready,
    input logic credit_take,
    input logic credit_room,

    input logic [STORED_W-1:0] data_count,
    input logic [STORED_W-1:0] end_count,
    input logic                data_full,
    input logic [STORED_W-1:0] ripe,
    input logic                first_pending
);

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, which would check the edge that ends reset against inputs
  // driven during reset, so the reset is sampled like everything else. The formatter splits this
  // line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned POINTER_W = $clog2(BUFFER_DEPTH);

  logic push;

  assign push = words_valid && words_ready;

  controls_known :
  assert property (!$isunknown(
      {words_valid, words_ready, search_valid, search_start_ready, credit_take, credit_room}
  ))
  else $error("unknown handshake signal");

  // Storage
  push_with_room :
  assert property (push |-> !data_full)
  else $error("push into a full buffer");

  counts_in_step :
  assert property (data_count == end_count)
  else $error("data and end FIFOs hold %0d and %0d words", data_count, end_count);

  ripe_within_stored :
  assert property (ripe <= data_count)
  else $error("%0d ripe words of %0d stored", ripe, data_count);

  // Reads
  take_is_read :
  assert property (credit_take == search_valid)
  else $error("take differs from the read");

  read_with_room :
  assert property (search_valid |-> credit_room && (!first_pending || search_start_ready))
  else $error("read without room or, for a first word, without a locator");

  // Write cycle and end bit of every stored word, oldest at the read pointer
  logic [31:0] now;
  logic [31:0] written[BUFFER_DEPTH];
  logic [BUFFER_DEPTH-1:0] ends;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [STORED_W-1:0] tracked;

  function automatic logic [POINTER_W-1:0] next_pointer(logic [POINTER_W-1:0] pointer);
    return 32'(pointer) == BUFFER_DEPTH - 1 ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
      tracked <= '0;
    end else begin
      now <= now + 1'b1;
      if (push) begin
        write_pointer <= next_pointer(write_pointer);
      end
      if (search_valid) begin
        read_pointer <= next_pointer(read_pointer);
      end
      tracked <= tracked + STORED_W'(push) - STORED_W'(search_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      written[write_pointer] <= now;
      ends[write_pointer] <= words_last;
    end
  end

  logic head_ripe;

  assign head_ripe = tracked != '0 && now - written[read_pointer] >= BUFFER_DELAY;

  tracked_matches :
  assert property (tracked == data_count)
  else $error("buffer holds %0d words, %0d were pushed and not read", data_count, tracked);

  read_when_ripe :
  assert property (search_valid |-> head_ripe)
  else $error("word read %0d cycles after its write", now - written[read_pointer]);

  read_without_delay :
  assert property (head_ripe && credit_room && (!first_pending || search_start_ready) |->
                   search_valid)
  else $error("ripe word held with room for it");

  end_bit_kept :
  assert property (search_valid |-> search_last == ends[read_pointer])
  else $error("end bit changed in the buffer");

endmodule
