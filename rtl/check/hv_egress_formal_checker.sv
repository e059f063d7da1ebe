// Credit, frame ends and beat contents of the egress, as in its formal proofs. Beats are checked
// as they enter the output FIFO, against beats packed here from the slots in order.
module hv_egress_formal_checker
  import hv_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           advance,
    input logic                           push,
    input logic                           full,
    input slot_tag_t                      tag,
    input logic        [SLOT_SYMBOLS-1:0] hard,
    input logic                           record_valid,
    input logic        [       TAG_W-1:0] record_tag,
    input ksel_e                          record_ksel,
    input logic        [SLOT_INDEX_W-1:0] record_forced_slot,
    input logic        [      INFO_W-1:0] record_forced_info,
    input logic        [    WEIGHT_W-1:0] syndrome_weight,
    input logic                           beat_last,
    input dec_status_t                    beat_user,
    input logic        [      BEAT_W-1:0] beat_data
);

  localparam int unsigned KSELS = 4;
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
      && beat_user.tlast_missing == leaving.missing)
  else $error("tlast beat status differs from the frame's last slot");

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

endmodule
