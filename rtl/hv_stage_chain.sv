// The decoder's stages in a row; stage 0 starts from all-zero check records and ECC flags
//
// Every stage but the last has a mark channel of its own, delayed by the same number of advances,
// so that marks of frames settled in the same advance reach every record place together. Stage t
// sees the channels of stages 0 to t.
module hv_stage_chain
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    hv_flow_if.follower flow,
    hv_slot_if.sink chain_in,
    hv_slot_if.source chain_out,
    hv_ecc_if.chain ecc
);

  hv_slot_if link[STAGES+1] ();

  logic [STAGES-1:0] inject_applied;
  mark_t [STAGES-1:0] settled;
  marks_t channel;

  // Mark channels
  logic advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= flow.advance_next;
    end
  end

  for (genvar stage = 0; stage < MARK_CHANNELS; stage++) begin : g_channel
    mark_t delay_q[MARK_CHAIN_STEPS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        delay_q <= '{default: '0};
      end else if (advance) begin
        delay_q[0] <= settled[stage];
        for (int step = 1; step < MARK_CHAIN_STEPS; step++) begin
          delay_q[step] <= delay_q[step-1];
        end
      end
    end

    assign channel[stage] = delay_q[MARK_CHAIN_STEPS-1];
  end

  // The last stage's verdict has no stage to skip
  logic unused_settled;

  assign unused_settled = ^settled[STAGES-1];

  // Chain input
  assign link[0].tag = chain_in.tag;
  assign link[0].posterior = chain_in.posterior;
  assign link[0].check = '0;
  assign link[0].record_valid = chain_in.record_valid;
  assign link[0].record = chain_in.record;
  assign link[0].ecc = '0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    marks_t upstream;

    always_comb begin
      upstream = '0;
      for (int source = 0; source < MARK_CHANNELS; source++) begin
        if (source <= stage) begin
          upstream[source] = channel[source];
        end
      end
    end

    hv_stage #(
        .ECC_EN(ECC_EN)
    ) stage_inst (
        .clk(clk),
        .rst_n(rst_n),
        .advance_next(flow.advance_next),
        .in_tag(link[stage].tag),
        .in_posterior(link[stage].posterior),
        .in_check(link[stage].check),
        .in_record_valid(link[stage].record_valid),
        .in_record(link[stage].record),
        .out_tag(link[stage+1].tag),
        .out_posterior(link[stage+1].posterior),
        .out_check(link[stage+1].check),
        .out_record_valid(link[stage+1].record_valid),
        .out_record(link[stage+1].record),
        .in_ecc(link[stage].ecc),
        .out_ecc(link[stage+1].ecc),
        .record_has_reader(stage != STAGES - 1),
        .inject_arm(ecc.inject_arm && ecc.inject.stage == STAGE_INDEX_W'(stage)),
        .inject(ecc.inject),
        .inject_applied(inject_applied[stage]),
        .ecc_event(ecc.events[stage]),
        .marks(upstream),
        .settled(settled[stage])
    );
  end

  assign ecc.inject_applied = |inject_applied;

  // Chain output
  assign chain_out.tag = link[STAGES].tag;
  assign chain_out.posterior = link[STAGES].posterior;
  assign chain_out.check = link[STAGES].check;
  assign chain_out.record_valid = link[STAGES].record_valid;
  assign chain_out.record = link[STAGES].record;
  assign chain_out.ecc = link[STAGES].ecc;

endmodule
