// The decoder's stages in a row; stage 0 starts from all-zero check records and ECC flags
module hv_stage_chain
  import hv_pkg::*;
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

  // Chain input
  assign link[0].tag = chain_in.tag;
  assign link[0].posterior = chain_in.posterior;
  assign link[0].check = '0;
  assign link[0].record_valid = chain_in.record_valid;
  assign link[0].record = chain_in.record;
  assign link[0].ecc = '0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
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
        .ecc_event(ecc.events[stage])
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
