// Assertions bound to hv_encoder
module hv_encoder_checker
  import hv_pkg::*;
  import hv_enc_pkg::*;
#(
    localparam int unsigned STAMP_COUNT_W = $clog2(DESC_FIFO_DEPTH + 2)
) (
    input logic clk,
    input logic rst_n,

    // Streams
    input logic                    enc_desc_tvalid,
    input logic                    enc_desc_tready,
    input logic                    enc_in_tvalid,
    input logic                    enc_in_tready,
    input logic                    enc_out_tvalid,
    input logic                    enc_out_tready,
    input logic [SLOT_SYMBOLS-1:0] enc_out_tdata,
    input logic                    enc_out_tlast,
    input logic [  ENC_USER_W-1:0] enc_out_tuser,

    // Table port and stamps
    input logic table_request,
    input logic table_response_valid,
    input logic lookup_valid,
    input logic [BANKS-1:0] in_use,
    input logic [BANKS-1:0][STAMP_COUNT_W-1:0] stamp_count,

    // Gearbox
    input logic                    slot_valid,
    input logic                    slot_ready,
    input logic                    slot_last,
    input logic [SLOT_INDEX_W-1:0] slot_index,
    input logic [       TAG_W-1:0] slot_tag,
    input logic                    walk_active,
    input logic                    pending_valid,
    input logic                    owned,
    input logic                    ended,
    input logic [      FILL_W-1:0] fill,
    input logic [      FILL_W-1:0] place,
    input logic                    start_frame,
    input logic                    draws,
    input logic [      INFO_W-1:0] take,
    input logic                    takes_rest,
    input logic [SLOT_INDEX_W-1:0] walk_index,
    input logic [      BITS_W-1:0] walk_remaining,
    input logic [      INFO_W-1:0] walk_info_bits,
    input logic                    release_data,
    input logic                    load_beat,

    // Code of the offered slot
    input ksel_e                                 slot_ksel,
    input rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] slot_rotation,

    // Parity pipeline
    input logic                    coded_valid,
    input logic                    coded_ready,
    input logic [SLOT_SYMBOLS-1:0] coded_data,
    input logic                    coded_last,
    input logic [       TAG_W-1:0] coded_tag
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Signal groups and the slot expected after a transfer
  logic [2:0] source_controls;
  logic [4:0] controls;
  logic [SLOT_SYMBOLS+TAG_W:0] out_slot;
  logic [SLOT_SYMBOLS+TAG_W:0] coded_slot;
  logic [SLOT_INDEX_W-1:0] next_index_q;
  logic [TAG_W-1:0] slot_tag_q;

  assign source_controls = {enc_desc_tvalid, enc_in_tvalid, enc_out_tready};
  assign controls = {enc_desc_tready, enc_in_tready, enc_out_tvalid, slot_valid, coded_valid};
  assign out_slot = {enc_out_tdata, enc_out_tlast, enc_out_tuser};
  assign coded_slot = {coded_data, coded_last, coded_tag};

  always_ff @(posedge clk) begin
    next_index_q <= slot_index + 1'b1;
    slot_tag_q   <= slot_tag;
  end

  // Reset
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !enc_desc_tready && !enc_in_tready
      && !enc_out_tvalid)
  else $error("encoder stream handshake during reset");

  // Streams
  inputs_known :
  assert property (!$isunknown(source_controls))
  else $error("unknown encoder stream input");

  controls_known :
  assert property (!$isunknown(controls))
  else $error("unknown encoder handshake");

  out_known :
  assert property (enc_out_tvalid |-> !$isunknown(out_slot))
  else $error("unknown coded slot on enc_out");

  out_holds :
  assert property (enc_out_tvalid && !enc_out_tready |=> enc_out_tvalid && $stable(out_slot))
  else $error("enc_out dropped or changed a slot before its transfer");

  coded_holds :
  assert property (coded_valid && !coded_ready |=> coded_valid && $stable(coded_slot))
  else $error("parity output dropped or changed a slot before its transfer");

  // Table port
  response_follows_request :
  assert property (table_request |=> table_response_valid)
  else $error("no table response one cycle after the request");

  response_only_after_request :
  assert property (table_response_valid |-> lookup_valid)
  else $error("table response without a request");

  // Stamps
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    stamp_count_in_range :
    assert property (32'(stamp_count[b]) <= DESC_FIFO_DEPTH + 1)
    else $error("stamp count %0d of bank %0d out of range", stamp_count[b], b);

    in_use_follows_count :
    assert property (in_use[b] == (stamp_count[b] != '0))
    else $error("in_use of bank %0d disagrees with its stamp count", b);
  end

  // Gearbox
  fill_in_range :
  assert property (32'(fill) <= ACCUMULATOR_W)
  else $error("accumulator fill %0d above its width", fill);

  place_is_fill :
  assert property (place == fill)
  else $error("accumulator place %0d differs from the fill %0d", place, fill);

  unowned_is_empty :
  assert property (!owned |-> fill == '0 && !ended)
  else $error("accumulator holds bits without an owning frame");

  start_needs_free_accumulator :
  assert property (start_frame |-> !owned)
  else $error("frame started while the accumulator is owned");

  draw_needs_owner :
  assert property (slot_valid && slot_ready && draws |-> owned)
  else $error("slot drew information from an unowned accumulator");

  no_beat_at_release :
  assert property (release_data |-> !load_beat)
  else $error("beat appended in the cycle the accumulator is released");

  take_matches_walk :
  assert property (take == (walk_remaining < BITS_W'(walk_info_bits) ? INFO_W'(walk_remaining)
      : walk_info_bits) && draws == (walk_remaining != '0 || walk_index == '0)
      && takes_rest == (walk_remaining <= BITS_W'(walk_info_bits)))
  else $error("registered take %0d or its flags disagree with the walk", take);

  pending_behind_walk :
  assert property (pending_valid |-> walk_active)
  else $error("frame pending while the walk is idle");

  slot_needs_walk :
  assert property (slot_valid |-> walk_active)
  else $error("slot offered outside a frame");

  slot_last_at_end :
  assert property (slot_valid && slot_ready && slot_last |=> !slot_valid || slot_index == '0)
  else $error("slot after the last slot of a frame does not start a new frame");

  slot_index_steps :
  assert property (slot_valid && slot_ready && !slot_last |=> slot_index == next_index_q)
  else $error("slot index jumped inside a frame");

  slot_tag_holds :
  assert property (slot_valid && slot_ready && !slot_last |=> slot_tag == slot_tag_q)
  else $error("slot tag changed inside a frame");

  // Parity pipeline: the fold step rotates each row by its parity entry's field
  for (genvar row = 0; row < ROWS; row++) begin : g_parity_entry
    logic [KSELS-1:0] present_of;

    for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
      assign present_of[kind] = entry_present(
          slot_rotation[row][parity_column(ksel_e'(kind), row)]
      );
    end

    parity_entry_present :
    assert property (slot_valid |-> present_of[slot_ksel])
    else $error("parity entry of row %0d absent", row);
  end

endmodule
