// The decoder's stages in a row; stage 0 starts from all-zero check records
module hv_stage_chain
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hv_flow_if.follower flow,
    hv_slot_if.sink chain_in,
    hv_slot_if.source chain_out
);

  hv_slot_if link[STAGES+1] ();

  // Chain input
  assign link[0].tag = chain_in.tag;
  assign link[0].posterior = chain_in.posterior;
  assign link[0].check = '0;
  assign link[0].record_valid = chain_in.record_valid;
  assign link[0].record = chain_in.record;

  // Temporary ECC wiring: no injection, and the reports go nowhere
  assign link[0].ecc = '0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic unused_applied;
    ecc_event_t unused_event;

    hv_stage stage_inst (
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
        .inject_arm(1'b0),
        .inject('0),
        .inject_applied(unused_applied),
        .ecc_event(unused_event)
    );
  end

  // Chain output
  assign chain_out.tag = link[STAGES].tag;
  assign chain_out.posterior = link[STAGES].posterior;
  assign chain_out.check = link[STAGES].check;
  assign chain_out.record_valid = link[STAGES].record_valid;
  assign chain_out.record = link[STAGES].record;
  assign chain_out.ecc = link[STAGES].ecc;

endmodule
