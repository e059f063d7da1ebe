// Assertions bound to hv_frame_sched
module hv_frame_sched_checker
  import hv_pkg::*;
#(
    localparam int unsigned STAMP_COUNT_W = $clog2(DESC_FIFO_DEPTH + 2)
) (
    input logic clk,
    input logic rst_n,

    input logic              desc_tvalid,
    input logic              desc_tready,
    input logic [DESC_W-1:0] desc_tdata,

    input logic credit,
    input logic advance_next,
    input logic advance,

    input logic                            take,
    input logic                            discard,
    input slot_tag_t                       tag,
    input logic                            record_valid,
    input logic                            record_error,
    input logic          [FRAME_LEN_W-1:0] record_length,
    input frame_number_t                   record_number,
    input logic                            record_marked,
    input stage_count_t                    record_skipped,
    input logic                            held_one,

    input logic in_frame,
    input logic discarding,

    input logic table_request,
    input logic table_response_valid,

    input logic [BANKS-1:0] in_use,
    input logic [BANKS-1:0][STAMP_COUNT_W-1:0] stamp_count
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Descriptor stream
  desc_source_holds :
  assert property (desc_tvalid && !desc_tready |=> desc_tvalid && $stable(desc_tdata))
  else $error("descriptor source changed a beat before its transfer");

  desc_not_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !desc_tready)
  else $error("desc_tready high during reset");

  // Advance
  controls_known :
  assert property (!$isunknown({advance_next, advance, take, discard, record_valid, tag.valid}))
  else $error("unknown scheduler control");

  advance_needs_credit :
  assert property (advance_next |-> credit)
  else $error("advance without credit");

  advance_is_registered :
  assert property (1'b1 |=> advance == $past(advance_next))
  else $error("advance is not the registered advance_next");

  between_frames_always_advance :
  assert property (!in_frame && credit |-> advance_next)
  else $error("no advance between frames although credit allows it");

  frame_advance_carries_slot :
  assert property (in_frame && advance_next |=> tag.valid)
  else $error("an advance inside a frame carries no frame slot");

  // Buffer commands
  take_in_advance :
  assert property (take |-> advance)
  else $error("slot taken outside an advance");

  take_or_discard :
  assert property (!(take && discard))
  else $error("slot taken and discarded at once");

  pop_needs_slot :
  assert property (take || discard |-> held_one)
  else $error("pop from an empty input buffer");

  discard_between_frames :
  assert property (!(discarding && in_frame))
  else $error("discarding inside a frame");

  // Records and tags
  record_in_advance :
  assert property (record_valid |-> advance && (tag.first || tag.error))
  else $error("record outside a first slot or error marker");

  first_has_record :
  assert property (advance && tag.first |-> record_valid && tag.valid && tag.index == '0
      && !record_error && record_length >= FRAME_LEN_W'(MIN_FRAME)
      && record_length <= FRAME_LEN_W'(MAX_FRAME))
  else $error("first slot without a valid record");

  marker_is_empty :
  assert property (advance && tag.error |-> record_valid && record_error && !tag.valid
      && !tag.first && !tag.last)
  else $error("malformed error marker");

  record_pop_not_before_start :
  assert property (record_valid |-> in_frame || discarding)
  else $error("record queue popped in the cycle before a start");

  status_on_last_only :
  assert property (advance && (tag.tlast_early || tag.tlast_missing) |-> tag.last
      && !(tag.tlast_early && tag.tlast_missing))
  else $error("tlast status outside the last slot");

  frame_state_follows_tag :
  assert property (advance && tag.valid |-> in_frame == !tag.last)
  else $error("frame state disagrees with the slot tag");

  // Frame numbers: one per frame that carries a record into the chain, none for an error marker
  frame_number_t number_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      number_q <= '0;
    end else if (record_valid && !record_error) begin
      number_q <= number_q + 1'b1;
    end
  end

  frame_numbered :
  assert property (record_valid && !record_error |-> record_number == number_q)
  else $error("frame number %0d, expected %0d", $sampled(record_number), $sampled(number_q));

  marker_unnumbered :
  assert property (record_valid && record_error |-> record_number == '0)
  else $error("error marker with frame number %0d", $sampled(record_number));

  record_unmarked :
  assert property (record_valid |-> !record_marked && record_skipped == '0)
  else
    $error(
        "record leaves the scheduler marked or with %0d skipped stages", $sampled(record_skipped)
    );

  // Slot indices count up to N - 1
  logic [SLOT_INDEX_W-1:0] expected_index_q;
  logic [SLOT_INDEX_W-1:0] frame_last_q;

  always_ff @(posedge clk) begin
    if (advance && tag.first) begin
      frame_last_q <= SLOT_INDEX_W'(record_length - 1'b1);
    end
    if (advance && tag.valid) begin
      expected_index_q <= tag.index + 1'b1;
    end
  end

  index_counts :
  assert property (advance && tag.valid && !tag.first |-> tag.index == expected_index_q)
  else $error("slot index %0d, expected %0d", tag.index, expected_index_q);

  last_at_end :
  assert property (advance && tag.valid && !tag.first |-> tag.last == (tag.index == frame_last_q))
  else $error("last flag wrong at index %0d", tag.index);

  // Table port
  response_follows_request :
  assert property (table_request |=> table_response_valid)
  else $error("no table response one cycle after the request");

  response_only_after_request :
  assert property (table_response_valid |-> $past(table_request))
  else $error("table response without a request");

  // Bank stamps
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    in_use_matches_count :
    assert property (in_use[b] == (stamp_count[b] != '0))
    else $error("in_use of bank %0d disagrees with its stamp count", b);

    stamp_count_in_range :
    assert property (32'(stamp_count[b]) <= DESC_FIFO_DEPTH + 1)
    else $error("stamp count of bank %0d out of range", b);
  end

endmodule
