// Assertions bound to hv_egress
module hv_egress_checker
  import hv_pkg::*;
#(
    parameter int unsigned FILL_W = 8,
    parameter bit SOFT_EN = 1'b1,
    parameter int unsigned OUTPUT_COUNT_W = 5,
    parameter int unsigned CREDIT_LIMIT = 14
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        advance_next,
    input logic                        credit,
    input logic                        advance,
    input logic                        push,
    input logic                        soft_push,
    input logic                        full,
    input logic                        soft_full,
    input logic   [OUTPUT_COUNT_W-1:0] count,
    input logic   [OUTPUT_COUNT_W-1:0] soft_count,
    input logic                        push_last,
    input logic                        last_slot,
    input logic   [        INFO_W-1:0] kept,
    input logic   [        FILL_W-1:0] fill,
    input event_t                      events,
    input logic                        dec_out_tvalid,
    input logic                        dec_out_tready,
    input logic   [        BEAT_W-1:0] dec_out_tdata,
    input logic                        dec_out_tlast,
    input logic   [    DEC_USER_W-1:0] dec_out_tuser,
    input logic                        soft_out_tvalid,
    input logic                        soft_out_tready,
    input logic   [   SOFT_BEAT_W-1:0] soft_out_tdata,
    input logic                        soft_out_tlast
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other input, so the edge that ends it is not checked against
  // values driven during reset. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  controls_known :
  assert property (!$isunknown(
      {advance_next, credit, advance, push, soft_push, dec_out_tvalid, soft_out_tvalid}
  ))
  else $error("unknown flow or output control");

  // Scheduler side
  advance_needs_credit :
  assert property (advance_next |-> credit)
  else $error("advance without egress credit");

  pushes_on_advance :
  assert property (push |-> advance)
  else $error("beat pushed outside an advance");

  // Output FIFOs
  pushed_together :
  assert property (soft_push == (SOFT_EN && push))
  else $error("hard and soft FIFOs pushed in different cycles");

  no_push_when_full :
  assert property (push |-> !full)
  else $error("beat pushed into a full hard FIFO");

  no_soft_push_when_full :
  assert property (soft_push |-> !soft_full)
  else $error("beat pushed into a full soft FIFO");

  credit_leaves_room :
  assert property (credit |-> 32'(count) <= CREDIT_LIMIT && 32'(soft_count) <= CREDIT_LIMIT)
  else $error("credit with %0d hard and %0d soft beats waiting", count, soft_count);

  // Gearbox
  fill_in_range :
  assert property (32'(fill) <= BEAT_W)
  else $error("gearbox fill %0d above a beat", fill);

  last_slot_carries_no_bits :
  assert property (last_slot |-> kept == '0)
  else $error("a frame's last slot carries %0d information bits", kept);

  // dec_out stream
  output_holds :
  assert property (dec_out_tvalid && !dec_out_tready |=> dec_out_tvalid && $stable(
      {dec_out_tdata, dec_out_tlast, dec_out_tuser}
  ))
  else $error("dec_out beat dropped or changed before its transfer");

  last_with_valid :
  assert property (disable iff (1'b0)
      (!dec_out_tlast || dec_out_tvalid) && (!soft_out_tlast || soft_out_tvalid))
  else $error("tlast high without tvalid");

  user_on_last_only :
  assert property (dec_out_tvalid && !dec_out_tlast |-> dec_out_tuser == '0)
  else $error("status on a beat that is not a frame's last");

  // soft_out stream
  soft_output_holds :
  assert property (soft_out_tvalid && !soft_out_tready |=> soft_out_tvalid && $stable(
      {soft_out_tdata, soft_out_tlast}
  ))
  else $error("soft_out beat dropped or changed before its transfer");

  // Reset and the absent soft output are checked on the current value, without the default disable
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !dec_out_tvalid && !soft_out_tvalid)
  else $error("output tvalid high in reset");

  if (!SOFT_EN) begin : g_no_soft
    soft_absent_quiet :
    assert property (disable iff (1'b0) !soft_out_tvalid && soft_out_tdata == '0 && !soft_out_tlast)
    else $error("soft_out active in a build without soft output");
  end

  // Stages in the status: none for an error frame, at least stage 0 for a decoded one
  function automatic dec_status_t status_of(logic [DEC_USER_W-1:0] user);
    return user;
  endfunction

  logic status_invalid;
  stage_count_t status_stages;

  assign status_invalid = status_of(dec_out_tuser).desc_invalid;
  assign status_stages  = status_of(dec_out_tuser).stages;

  stages_in_status :
  assert property (dec_out_tvalid && dec_out_tlast |-> (status_invalid ? status_stages == '0 :
      status_stages != '0 && 32'(status_stages) <= STAGES))
  else
    $error(
        "%0d stages in the status of a frame, error frame %b",
        $sampled(
            status_stages
        ),
        $sampled(
            status_invalid
        )
    );

  // Events
  events_with_last_beat :
  assert property (events != '0 |-> $past(push_last))
  else $error("frame event without a frame's last beat");

  skipped_only_decoded :
  assert property (events.dec_skipped != '0 |-> events.dec_frame
      && 32'(events.dec_skipped) < STAGES)
  else
    $error(
        "%0d skipped stages counted for a frame that is not a decoded one",
        $sampled(
            events.dec_skipped
        )
    );

  frame_or_invalid :
  assert property (!(events.dec_frame && events.dec_desc_invalid))
  else $error("a frame counted both decoded and invalid");

  decoder_events_only :
  assert property (!events.enc_frame && !events.enc_desc_invalid && !events.enc_tlast_early &&
      !events.enc_tlast_missing)
  else $error("encoder event from the egress");

endmodule
