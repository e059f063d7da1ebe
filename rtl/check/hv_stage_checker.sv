// Assertions bound to hv_stage, on its ports only
module hv_stage_checker
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance_next,

    // Stage input
    input slot_tag_t in_tag,
    input posterior_slot_t in_posterior,
    input check_record_t in_check,
    input logic in_record_valid,
    input frame_record_t in_record,

    // Stage output
    input slot_tag_t out_tag,
    input posterior_slot_t out_posterior,
    input check_record_t out_check,
    input logic out_record_valid,
    input frame_record_t out_record
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like everything else, so the edge that ends it is not checked
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Own advance copy and the slot that entered last
  logic advance;
  logic previous_valid;
  logic previous_last;
  logic [SLOT_INDEX_W-1:0] previous_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
      previous_valid <= 1'b0;
      previous_last <= 1'b0;
      previous_index <= '0;
    end else begin
      advance <= advance_next;
      if (advance) begin
        previous_valid <= in_tag.valid;
        previous_last  <= in_tag.last;
        previous_index <= in_tag.index;
      end
    end
  end

  // Slot streams, both sides registered on the same advance
  input_stable :
  assert property (!advance |=> $stable(
      {in_tag, in_posterior, in_check, in_record_valid, in_record}
  ))
  else $error("stage input changed without an advance");

  output_stable :
  assert property (!advance |=> $stable(
      {out_tag, out_posterior, out_check, out_record_valid, out_record}
  ))
  else $error("stage output changed without an advance");

  // Frames enter whole, with their record on the first slot
  record_with_first_slot :
  assert property (advance && in_tag.valid |-> in_record_valid == in_tag.first)
  else
    $error(
        "frame slot %0d: first %b with record_valid %b", in_tag.index, in_tag.first, in_record_valid
    );

  first_slot_index :
  assert property (advance && in_tag.valid && in_tag.first |-> in_tag.index == '0)
  else $error("first slot has index %0d", in_tag.index);

  frame_continues :
  assert property (advance && previous_valid && !previous_last |->
      in_tag.valid && !in_tag.first && in_tag.index == previous_index + 1'b1)
  else $error("slot %0d of a frame not followed by the next", previous_index);

  frame_resumes :
  assert property (advance && in_tag.valid && !in_tag.first |-> previous_valid && !previous_last)
  else $error("slot %0d entered without its predecessor", in_tag.index);

  // Frame records leave with first slots and error markers only
  record_leaves_with_first_slot :
  assert property (out_tag.valid |-> out_record_valid == out_tag.first)
  else
    $error(
        "slot %0d left with first %b and record_valid %b",
        out_tag.index,
        out_tag.first,
        out_record_valid
    );

  marker_leaves_with_record :
  assert property (!out_tag.valid && out_record_valid |-> out_tag.error && out_record.error)
  else $error("record_valid on an empty slot that is no error marker");

endmodule
