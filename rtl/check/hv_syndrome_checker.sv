// Assertions bound to hv_syndrome
module hv_syndrome_checker
  import hv_pkg::*;
#(
    parameter bit SOFT_EN = 1'b1
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  advance,
    input slot_tag_t                                             chain_tag,
    input logic                                                  chain_record_valid,
    input logic                                                  chain_record_error,
    input logic              [ FRAME_LEN_W-1:0]                  chain_length,
    input ksel_e                                                 chain_ksel,
    input logic              [   MODULUS_W-1:0]                  chain_modulus,
    input delay_t            [        ROWS-1:0][MAX_COLUMNS-1:0] chain_delay,
    input rotation_t         [        ROWS-1:0][MAX_COLUMNS-1:0] chain_rotation,
    input stage_count_t                                          chain_skipped,
    input slot_tag_t                                             decision_tag,
    input logic                                                  decision_record_valid,
    input stage_count_t                                          decision_skipped,
    input logic              [SLOT_SYMBOLS-1:0]                  decision_hard,
    input reliability_slot_t                                     decision_reliability,
    input logic              [    WEIGHT_W-1:0]                  decision_weight,
    input logic              [     COUNT_W-1:0]                  corrected_ones,
    input logic              [     COUNT_W-1:0]                  corrected_zeros
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other input, so the edge that ends it is not checked against
  // values driven during reset. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Profile rules the history banks and the tap masks rely on
  function automatic bit profile_fits(ksel_e ksel, logic [MODULUS_W-1:0] modulus,
                                      delay_t [ROWS-1:0][MAX_COLUMNS-1:0] delay_table,
                                      rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] rotation_table);
    int unsigned columns;
    int unsigned delta;
    if (!ksel_supported(ksel) || 32'(modulus) > MAX_MODULUS) begin
      return 1'b0;
    end
    columns = columns_of(ksel);
    delta   = delta_of(ksel);
    for (int unsigned column = 0; column < columns; column++) begin
      logic [3:0] classes = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        int unsigned delay = 32'(delay_table[row][column]);
        if (delay >= 32'(modulus) || (entry_present(
                rotation_table[row][column]
            ) && 32'(rotation_table[row][column]) >= delta)) begin
          return 1'b0;
        end
        if (classes[delay%4] || (delay % 4 == 0 && delay != 0)) begin
          return 1'b0;
        end
        classes[delay%4] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // Frame in progress at the chain output
  logic in_frame;
  logic [SLOT_INDEX_W-1:0] previous_index;
  logic [FRAME_LEN_W-1:0] frame_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      previous_index <= '0;
      frame_length <= '0;
    end else if (advance && chain_tag.valid) begin
      in_frame <= !chain_tag.last;
      previous_index <= chain_tag.index;
      if (chain_tag.first) begin
        frame_length <= chain_length;
      end
    end
  end

  controls_known :
  assert property (!$isunknown({advance, chain_tag, chain_record_valid}))
  else $error("unknown advance or chain tag");

  // Slot order at the chain output
  first_slot_opens :
  assert property (advance && chain_tag.valid && chain_tag.first |->
      !in_frame && chain_tag.index == '0 && chain_record_valid)
  else $error("first slot %0d without a frame record or inside a frame", chain_tag.index);

  slots_in_order :
  assert property (advance && chain_tag.valid && !chain_tag.first |->
      in_frame && chain_tag.index == previous_index + 1'b1)
  else $error("slot %0d does not follow slot %0d of its frame", chain_tag.index, previous_index);

  no_gap_in_frame :
  assert property (advance && !chain_tag.valid |-> !in_frame)
  else $error("empty slot inside a frame");

  last_slot_ends :
  assert property (advance && chain_tag.valid && !chain_tag.first |->
      chain_tag.last == (32'(chain_tag.index) + 1 == 32'(frame_length)))
  else $error("last flag on slot %0d of a frame of %0d", chain_tag.index, frame_length);

  record_on_first_or_marker :
  assert property (advance && chain_record_valid |->
      (chain_tag.valid && chain_tag.first) || (chain_tag.error && chain_record_error))
  else $error("frame record on a slot that is neither first nor an error marker");

  marker_between_frames :
  assert property (advance && chain_tag.error |->
      !chain_tag.valid && chain_record_valid && chain_record_error && !in_frame)
  else $error("error marker inside a frame or without its record");

  profile_fits_banks :
  assert property (advance && chain_tag.valid && chain_tag.first |-> profile_fits(
      chain_ksel, chain_modulus, chain_delay, chain_rotation
  ))
  else $error("frame profile breaks a table rule the history banks rely on");

  skipped_below_stages :
  assert property (advance && chain_tag.valid && chain_tag.first |-> 32'(chain_skipped) < STAGES)
  else $error("frame skipped by %0d stages, stage 0 never skips", $sampled(chain_skipped));

  // Registered outputs
  decision_holds :
  assert property (!advance |=> $stable(
      {decision_tag, decision_record_valid, decision_hard, decision_reliability, decision_weight}
  ))
  else $error("decision changed without an advance");

  // Every symbol of a skipped frame leaves with the largest reliability
  if (SOFT_EN) begin : g_soft
    logic frame_skipped_q;
    logic frame_skipped;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frame_skipped_q <= 1'b0;
      end else if (decision_record_valid) begin
        frame_skipped_q <= decision_skipped != '0;
      end
    end

    assign frame_skipped = decision_record_valid ? decision_skipped != '0 : frame_skipped_q;

    skipped_at_maximum :
    assert property (decision_tag.valid && frame_skipped |->
        decision_reliability == {SLOT_SYMBOLS{RELIABILITY_W'(RELIABILITY_MAX)}})
    else $error("reliability below the maximum in a skipped frame");
  end else begin : g_no_soft
    logic unused_skipped;
    assign unused_skipped = ^decision_skipped;

    reliability_absent :
    assert property (disable iff (1'b0) decision_reliability == '0)
    else $error("reliability in a build without soft output");
  end

  counts_only_on_advance :
  assert property (!advance |=> corrected_ones == '0 && corrected_zeros == '0)
  else $error("corrected counts without an advance");

  counts_in_range :
  assert property (32'(corrected_ones) + 32'(corrected_zeros) <= SLOT_SYMBOLS)
  else $error("corrected counts %0d and %0d exceed a slot", corrected_ones, corrected_zeros);

endmodule
