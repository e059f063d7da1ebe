// Credit, frame ends, beat contents, beat order on both streams and the lead of one stream over
// the other, as in the formal proofs of the egress. Beats are checked as they enter the output
// FIFOs against beats packed here from the slots in order, and as they leave against the beats
// pushed.
module hv_egress_formal_checker
  import hv_pkg::*;
#(
    parameter bit SOFT_EN = 1'b1,
    parameter int unsigned ELEMENT_W = 1 + RELIABILITY_W
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               advance,
    input logic                               push,
    input logic                               full,
    input slot_tag_t                          tag,
    input logic        [    SLOT_SYMBOLS-1:0] hard,
    input logic                               record_valid,
    input logic        [           TAG_W-1:0] record_tag,
    input ksel_e                              record_ksel,
    input logic        [    SLOT_INDEX_W-1:0] record_forced_slot,
    input logic        [          INFO_W-1:0] record_forced_info,
    input logic        [        WEIGHT_W-1:0] syndrome_weight,
    input ecc_flags_t                         ecc,
    input logic                               beat_last,
    input dec_status_t                        beat_user,
    input logic        [          BEAT_W-1:0] beat_data,
    input logic                               beat_marker,
    input logic                               beat_flush,
    input logic        [BEAT_W*ELEMENT_W-1:0] beat_elements,
    input logic                               dec_out_tvalid,
    input logic                               dec_out_tready,
    input logic        [          BEAT_W-1:0] dec_out_tdata,
    input logic                               dec_out_tlast,
    input dec_status_t                        dec_out_tuser,
    input logic                               soft_out_tvalid,
    input logic                               soft_out_tready,
    input logic        [     SOFT_BEAT_W-1:0] soft_out_tdata,
    input logic                               soft_out_tlast
);

  localparam int unsigned PUSH_STAGES = 5;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Information index of each symbol, or NO_INFO at a parity column
  localparam int unsigned INDEX_W = 8;
  localparam logic [INDEX_W-1:0] NO_INFO = '1;

  typedef logic [KSELS-1:0][SLOT_SYMBOLS-1:0][INDEX_W-1:0] info_index_t;

  function automatic info_index_t build_info_index();
    info_index_t table_value;
    for (int kind = 0; kind < KSELS; kind++) begin
      int unsigned position = 0;
      for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        table_value[kind][symbol] = NO_INFO;
        if (ksel_supported(ksel_e'(kind))) begin
          int unsigned column = symbol / delta_of(ksel_e'(kind));
          if (column != parity_column(
                  ksel_e'(kind), 0
              ) && column != parity_column(
                  ksel_e'(kind), 1
              ) && column != parity_column(
                  ksel_e'(kind), 2
              )) begin
            table_value[kind][symbol] = INDEX_W'(position);
            position++;
          end
        end
      end
    end
    return table_value;
  endfunction

  localparam info_index_t INFO_INDEX = build_info_index();

  logic unused_reserved;
  assign unused_reserved = ^{beat_user.reserved_high, beat_user.reserved_low};

  logic hard_pop;

  assign hard_pop = dec_out_tvalid && dec_out_tready;

  // Credit
  push_never_full :
  assert property (push |-> !full)
  else $error("beat pushed into a full output FIFO");

  // Slot classes
  logic marker;
  logic first_slot;
  logic frame_end;

  assign marker = !tag.valid && tag.error;
  assign first_slot = tag.valid && tag.first;
  assign frame_end = marker || tag.valid && tag.last;

  // Frame in progress
  logic [TAG_W-1:0] frame_tag;
  ksel_e frame_ksel;
  logic [SLOT_INDEX_W-1:0] forced_slot;
  logic [INFO_W-1:0] forced_info;

  always_ff @(posedge clk) begin
    if (advance && first_slot && record_valid) begin
      frame_tag   <= record_tag;
      frame_ksel  <= record_ksel;
      forced_slot <= record_forced_slot;
      forced_info <= record_forced_info;
    end
  end

  // Frame ends on their way to the FIFO, five advances from arrival to push
  typedef struct packed {
    logic marker;
    logic [TAG_W-1:0] tag;
    logic [WEIGHT_W-1:0] weight;
    ecc_flags_t ecc;
    logic early;
    logic missing;
  } frame_end_t;

  logic [PUSH_STAGES-1:0] end_stages;
  frame_end_t [PUSH_STAGES-1:0] end_info;
  frame_end_t arriving;
  frame_end_t leaving;
  logic leaving_end;

  always_comb begin
    arriving.marker = marker;
    arriving.tag = marker ? record_tag : frame_tag;
    arriving.weight = syndrome_weight;
    arriving.ecc = ecc;
    arriving.early = tag.tlast_early;
    arriving.missing = tag.tlast_missing;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_stages <= '0;
    end else if (advance) begin
      end_stages <= {end_stages[PUSH_STAGES-2:0], frame_end};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) end_info <= {end_info[PUSH_STAGES-2:0], arriving};
  end

  assign leaving = end_info[PUSH_STAGES-1];
  assign leaving_end = advance && end_stages[PUSH_STAGES-1];

  one_tlast_per_frame_end :
  assert property ((push && beat_last) == leaving_end)
  else $error("tlast %0b, frame end %0b", $sampled(push && beat_last), $sampled(leaving_end));

  tlast_tag :
  assert property (leaving_end |-> beat_user.tag == leaving.tag)
  else $error("tlast beat tag %h, frame tag %h", $sampled(beat_user.tag), $sampled(leaving.tag));

  tlast_invalid_flag :
  assert property (leaving_end |-> beat_user.desc_invalid == leaving.marker)
  else
    $error(
        "DESC_INVALID %0b, marker %0b", $sampled(beat_user.desc_invalid), $sampled(leaving.marker)
    );

  tlast_status :
  assert property (leaving_end && !leaving.marker |-> beat_user.syndrome_weight == leaving.weight
      && beat_user.uncorrectable == (leaving.weight != '0) && beat_user.tlast_early == leaving.early
      && beat_user.tlast_missing == leaving.missing
      && beat_user.ecc_corrected == leaving.ecc.corrected
      && beat_user.ecc_uncorrectable == leaving.ecc.uncorrectable)
  else $error("tlast beat status differs from the frame's last slot");

  marker_ecc_clear :
  assert property (leaving_end && leaving.marker |-> !beat_user.ecc_corrected
      && !beat_user.ecc_uncorrectable)
  else $error("error frame beat with ECC flags");

  marker_beat_empty :
  assert property (leaving_end && leaving.marker |-> beat_data == '0)
  else $error("error frame beat carries data");

  // Beats packed from the kept information bits of each frame, last one zero-padded
  logic frame_bits[$];
  logic [BEAT_W-1:0] expected_data[$];
  logic expected_last[$];
  logic next_expected;
  logic [BEAT_W-1:0] next_data;
  logic next_last;

  function automatic int unsigned kept_bits(ksel_e ksel, logic [SLOT_INDEX_W-1:0] index,
                                            logic [SLOT_INDEX_W-1:0] slot, logic [INFO_W-1:0] info);
    if (index < slot) return info_bits_of(ksel);
    if (index == slot) return 32'(info);
    return 0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_bits.delete();
      expected_data.delete();
      expected_last.delete();
    end else begin
      if (push && expected_data.size() != 0) begin
        void'(expected_data.pop_front());
        void'(expected_last.pop_front());
      end

      if (advance && marker) begin
        expected_data.push_back('0);
        expected_last.push_back(1'b1);
      end else if (advance && tag.valid) begin
        ksel_e ksel;
        int unsigned kept;
        logic [BEAT_W-1:0] beat;
        ksel = first_slot ? record_ksel : frame_ksel;
        kept = first_slot ? kept_bits(ksel, tag.index, record_forced_slot, record_forced_info) :
            kept_bits(ksel, tag.index, forced_slot, forced_info);
        if (first_slot) frame_bits.delete();

        for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
          if (INFO_INDEX[ksel][symbol] != NO_INFO && 32'(INFO_INDEX[ksel][symbol]) < kept) begin
            frame_bits.push_back(hard[symbol]);
          end
        end

        if (tag.last && frame_bits.size() == 0) begin
          expected_data.push_back('0);
          expected_last.push_back(1'b1);
        end

        while (frame_bits.size() > BEAT_W || tag.last && frame_bits.size() != 0) begin
          beat = '0;
          for (int position = 0; position < BEAT_W && frame_bits.size() != 0; position++) begin
            beat[position] = frame_bits.pop_front();
          end
          expected_data.push_back(beat);
          expected_last.push_back(tag.last && frame_bits.size() == 0);
        end
      end
    end

    next_expected <= expected_data.size() != 0;
    next_data <= expected_data.size() != 0 ? expected_data[0] : '0;
    next_last <= expected_last.size() != 0 ? expected_last[0] : 1'b0;
  end

  beat_expected :
  assert property (push |-> next_expected)
  else $error("beat pushed that no slot produced");

  beat_contents :
  assert property (push && next_expected |-> beat_data == next_data && beat_last == next_last)
  else $error("beat %h, expected %h", $sampled(beat_data), $sampled(next_data));

  // Beats pushed and not yet taken on dec_out, oldest first
  typedef struct packed {
    logic last;
    dec_status_t user;
    logic [BEAT_W-1:0] data;
  } hard_beat_t;

  hard_beat_t hard_beats[$];
  int unsigned hard_waiting;
  hard_beat_t hard_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hard_beats.delete();
    end else begin
      if (hard_pop && hard_beats.size() != 0) void'(hard_beats.pop_front());
      if (push) hard_beats.push_back({beat_last, beat_user, beat_data});
    end
    hard_waiting <= hard_beats.size();
    hard_head <= hard_beats.size() != 0 ? hard_beats[0] : '0;
  end

  hard_valid_when_waiting :
  assert property (dec_out_tvalid == (hard_waiting != 0))
  else $error("dec_out_tvalid %0b, %0d waiting", $sampled(dec_out_tvalid), $sampled(hard_waiting));

  hard_in_order :
  assert property (dec_out_tvalid && hard_waiting != 0 |-> dec_out_tdata == hard_head.data &&
      dec_out_tlast == hard_head.last && dec_out_tuser == hard_head.user)
  else
    $error("dec_out beat %h, oldest pushed %h", $sampled(dec_out_tdata), $sampled(hard_head.data));

  if (SOFT_EN) begin : g_soft

    typedef struct packed {
      logic last;
      logic [SOFT_BEAT_W-1:0] data;
    } soft_beat_t;

    // The soft beat register of the egress sits in a generate block that a bind cannot reach, so
    // we form each soft beat here from the gearbox in the advance before its push.
    function automatic logic [SOFT_W-1:0] soft_value(logic [ELEMENT_W-1:0] element);
      logic [SOFT_W-1:0] magnitude;
      magnitude = SOFT_W'(element[ELEMENT_W-1:1]);
      return element[0] ? -magnitude : magnitude;
    endfunction

    logic soft_pop;

    assign soft_pop = soft_out_tvalid && soft_out_tready;

    soft_beat_t next_soft;

    always_ff @(posedge clk) begin
      if (advance) begin
        next_soft.last <= beat_marker || beat_flush;
        for (int position = 0; position < BEAT_W; position++) begin
          next_soft.data[SOFT_W*position+:SOFT_W] <= beat_marker ? '0 :
              soft_value(beat_elements[ELEMENT_W*position+:ELEMENT_W]);
        end
      end
    end

    // Beats pushed and not yet taken on soft_out, oldest first
    soft_beat_t soft_beats[$];
    int unsigned soft_waiting;
    soft_beat_t soft_head;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        soft_beats.delete();
      end else begin
        if (soft_pop && soft_beats.size() != 0) void'(soft_beats.pop_front());
        if (push) soft_beats.push_back(next_soft);
      end
      soft_waiting <= soft_beats.size();
      soft_head <= soft_beats.size() != 0 ? soft_beats[0] : '0;
    end

    soft_valid_when_waiting :
    assert property (soft_out_tvalid == (soft_waiting != 0))
    else $error("soft tvalid %0b, %0d waiting", $sampled(soft_out_tvalid), $sampled(soft_waiting));

    soft_in_order :
    assert property (soft_out_tvalid && soft_waiting != 0 |-> soft_out_tdata == soft_head.data &&
        soft_out_tlast == soft_head.last)
    else
      $error("soft beat %h, oldest pushed %h", $sampled(soft_out_tdata), $sampled(soft_head.data));

    // Beats taken from dec_out less beats taken from soft_out
    int   lead;
    logic hard_taken;
    logic soft_taken;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lead <= 0;
        hard_taken <= 1'b0;
        soft_taken <= 1'b0;
      end else begin
        lead <= lead + int'(hard_pop) - int'(soft_pop);
        if (hard_pop) hard_taken <= 1'b1;
        if (soft_pop) soft_taken <= 1'b1;
      end
    end

    lead_in_range :
    assert property (lead <= 16 && lead >= -16)
    else $error("one stream leads the other by %0d beats", $sampled(lead));

    hard_lead_15 :
    cover property (!soft_taken && lead == 15);
    hard_lead_16 :
    cover property (!soft_taken && lead == 16);
    soft_lead_15 :
    cover property (!hard_taken && lead == -15);
    soft_lead_16 :
    cover property (!hard_taken && lead == -16);

  end else begin : g_no_soft
    logic unused_soft;
    assign unused_soft = ^{beat_marker, beat_flush, beat_elements, soft_out_tvalid, soft_out_tready,
        soft_out_tdata, soft_out_tlast};
  end

endmodule
