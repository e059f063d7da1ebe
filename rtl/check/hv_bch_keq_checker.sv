// Assertions bound to hv_bch_keq
module hv_bch_keq_checker
  import hv_bch_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             syndromes_valid,
    input logic             syndromes_ready,
    input syndrome_record_t syndromes_record,
    input logic             locators_valid,
    input logic             locators_ready,
    input locator_record_t  locators_record,
    input logic             emit,
    input logic             busy
);

  // Cycles from taking a syndrome record to offering its locator record, while the output is free
  localparam int unsigned LOCATOR_LATENCY = 24;
  localparam int unsigned AGE_W = $clog2(LOCATOR_LATENCY + 2);
  // One record in the engine and one in the output register
  localparam int unsigned CAPACITY = 2;

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic take;
  logic give;
  logic stall;

  assign take  = syndromes_valid && syndromes_ready;
  assign give  = locators_valid && locators_ready;
  assign stall = locators_valid && !locators_ready;

  // Handshakes
  // Flops take their reset at the first edge, so this checks the cycle after each reset cycle
  quiet_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !locators_valid && !busy)
  else $error("locator record offered or busy after a reset cycle");

  controls_known :
  assert property (!$isunknown(
      {syndromes_valid, syndromes_ready, locators_valid, locators_ready, emit, busy}
  ))
  else $error("unknown handshake signal");

  syndromes_held :
  assert property (syndromes_valid && !syndromes_ready |=> syndromes_valid && $stable(
      syndromes_record
  ))
  else $error("syndrome record dropped or changed while waiting");

  locators_held :
  assert property (locators_valid && !locators_ready |=> locators_valid && $stable(locators_record))
  else $error("locator record dropped or changed while waiting");

  locators_known :
  assert property (locators_valid |-> !$isunknown(locators_record))
  else $error("unknown field in an offered locator record");

  beyond_from_degree :
  assert property (locators_valid |->
                   locators_record.beyond == (locators_record.degree > DEGREE_W'(CORRECTABLE)))
  else $error("beyond does not match the degree");

  locator_constant_nonzero :
  assert property (locators_valid |-> locators_record.start[0] != '0)
  else $error("locator with a zero constant term");

  // Records inside, and the age of the one in the engine
  logic [1:0] inside_q;
  logic engine_full_q;
  logic stalled_q;
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_q <= '0;
      engine_full_q <= 1'b0;
      stalled_q <= 1'b0;
      age_q <= '0;
    end else begin
      inside_q <= inside_q + 2'(take) - 2'(give);
      if (take) begin
        engine_full_q <= 1'b1;
        stalled_q <= 1'b0;
        age_q <= AGE_W'(1);
      end else begin
        if (emit) engine_full_q <= 1'b0;
        if (stall) stalled_q <= 1'b1;
        if (age_q <= AGE_W'(LOCATOR_LATENCY)) age_q <= age_q + 1'b1;
      end
    end
  end

  // Counts
  never_more_out :
  assert property (give |-> inside_q != '0)
  else $error("more locator records out than syndrome records in");

  capacity_kept :
  assert property (inside_q <= 2'(CAPACITY))
  else $error("more records inside than the unit can hold");

  emit_needs_record :
  assert property (emit |-> engine_full_q && (!locators_valid || locators_ready))
  else $error("locator written without a record or over a waiting one");

  busy_while_inside :
  assert property (busy == (inside_q != '0))
  else $error("busy does not match the records inside");

  // Timing
  latency_kept :
  assert property (engine_full_q && !stalled_q && !stall |-> age_q < AGE_W'(LOCATOR_LATENCY))
  else $error("locator record later than %0d cycles after its syndrome record", LOCATOR_LATENCY);

  spacing_kept :
  assert property (engine_full_q && !stalled_q && !stall && age_q >= AGE_W'(KEQ_SPACING) |->
                   syndromes_ready || emit)
  else $error("not ready for a record %0d cycles after the last one", KEQ_SPACING);

  ready_when_empty :
  assert property (inside_q == '0 |-> syndromes_ready)
  else $error("not ready while empty");

endmodule
