// Assertions on the ECC registers: injection handshake, counters and capture
module hv_ecc_regs_checker
  import hv_pkg::*;
#(
    localparam int unsigned COUNTER_W = 32,
    localparam int unsigned CAPTURE_W = 1 + STAGE_INDEX_W + 2 + ECC_BANK_W + ECC_ADDRESS_W,
    localparam int unsigned INJECT_W  = STAGE_INDEX_W + 2 + ECC_BANK_W + 2 * ECC_BIT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Injection
    input logic                inject_write,
    input logic                written_arm,
    input logic                armed,
    input logic                inject_arm,
    input logic [INJECT_W-1:0] inject,
    input logic                inject_applied,

    // Counters, capture and fatal status
    input logic                 clear_counters,
    input logic [COUNTER_W-1:0] corrected_count,
    input logic [COUNTER_W-1:0] uncorrectable_count,
    input logic                 clear_capture,
    input logic                 capture_valid,
    input logic [CAPTURE_W-1:0] capture,
    input logic                 fatal
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Injection handshake
  one_arm_per_write :
  assert property ($past(rst_n) |-> inject_arm == $past(inject_write && written_arm))
  else $error("arm pulse without an accepted arming write, or none after one");

  write_only_disarmed :
  assert property (inject_write |-> !armed)
  else $error("ECC_INJECT written while armed");

  armed_with_pulse :
  assert property (inject_arm |-> armed)
  else $error("arm pulse while ARM reads 0");

  fields_steady_while_armed :
  assert property (armed && $past(armed) |-> $stable(inject))
  else $error("injection fields changed while armed");

  arm_clears_on_applied :
  assert property ($past(rst_n) && $past(armed) && !armed |-> $past(inject_applied))
  else $error("ARM cleared without an applied injection");

  applied_while_armed :
  assert property (inject_applied |-> armed)
  else $error("a stage applied an injection that was not armed");

  // Counters saturate and never wrap
  corrected_saturates :
  assert property (corrected_count == '1 && !clear_counters |=> corrected_count == '1)
  else $error("ECC_CORRECTED left its limit without a clear");

  uncorrectable_saturates :
  assert property (uncorrectable_count == '1 && !clear_counters |=> uncorrectable_count == '1)
  else $error("ECC_UNCORRECT left its limit without a clear");

  corrected_rises :
  assert property (!clear_counters |=> corrected_count >= $past(corrected_count))
  else $error("ECC_CORRECTED fell without a clear");

  uncorrectable_rises :
  assert property (!clear_counters |=> uncorrectable_count >= $past(uncorrectable_count))
  else $error("ECC_UNCORRECT fell without a clear");

  // Capture and fatal status
  capture_holds :
  assert property (capture_valid && !clear_capture |=> capture_valid && $stable(capture))
  else $error("ECC_CAPTURE changed while valid and not cleared");

  fatal_sticky :
  assert property (fatal |=> fatal)
  else $error("ECC_FATAL cleared without reset");

endmodule
