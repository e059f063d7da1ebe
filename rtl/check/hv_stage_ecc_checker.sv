// Assertions bound to hv_stage_ecc on its ports
module hv_stage_ecc_checker
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic exit_live,
    input ecc_flags_t out_ecc,
    input logic inject_arm,
    input logic inject_applied,
    input ecc_event_t ecc_event
);

  // An advance reads in its own cycle, the next one reduces and the one after registers the event
  localparam int unsigned EVENT_DELAY = 3;

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like everything else, so the edge that ends it is not checked
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  outputs_known :
  assert property (!$isunknown({out_ecc, inject_applied, ecc_event}))
  else
    $error(
        "unknown ECC output: flags %b, applied %b, event %h", out_ecc, inject_applied, ecc_event
    );

  // Events
  event_after_advance :
  assert property (ecc_event.corrected || ecc_event.uncorrectable |-> $past(advance, EVENT_DELAY))
  else $error("ECC event %0d cycles after a cycle without an advance", EVENT_DELAY);

  fatal_is_control :
  assert property (ecc_event.fatal |-> ecc_event.uncorrectable && ecc_event.memory == ECC_CONTROL)
  else $error("fatal event that is not an uncorrectable control read");

  place_with_uncorrectable :
  assert property (!ecc_event.uncorrectable |->
      ecc_event.memory == ECC_WINDOW && ecc_event.bank == '0 && ecc_event.address == '0)
  else $error("event place without an uncorrectable read");

  window_place :
  assert property (ecc_event.uncorrectable && ecc_event.memory == ECC_WINDOW |->
      32'(ecc_event.bank) < ECC_WINDOW_BANKS && 32'(ecc_event.address) < WINDOW_WORDS)
  else $error("window bank %0d word %0d", ecc_event.bank, ecc_event.address);

  record_place :
  assert property (ecc_event.uncorrectable && ecc_event.memory == ECC_RECORD |->
      32'(ecc_event.bank) < RECORD_CODEWORDS && 32'(ecc_event.address) < WINDOW)
  else $error("record codeword %0d address %0d", ecc_event.bank, ecc_event.address);

  control_place :
  assert property (ecc_event.uncorrectable && ecc_event.memory == ECC_CONTROL |->
      ecc_event.bank == '0 && 32'(ecc_event.address) < WINDOW)
  else $error("control bank %0d address %0d", ecc_event.bank, ecc_event.address);

  memory_known :
  assert property (ecc_event.memory != 2'd3)
  else $error("event in memory 3");

  // Slot flags change with the slot and only for a live exit
  flags_with_slot :
  assert property (!advance |=> $stable(out_ecc))
  else $error("out_ecc changed without an advance");

  flags_live :
  assert property (advance && !exit_live |=> out_ecc == '0)
  else $error("out_ecc %b on an exit that is not live", out_ecc);

  // A stage without ECC never applies an injection, so only one with ECC keeps these rules
  if (ECC_EN) begin : g_injection
    // Armed from the pulse until the cycle after the one that applied it
    logic armed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed <= 1'b0;
      end else begin
        if (inject_applied) begin
          armed <= 1'b0;
        end
        if (inject_arm) begin
          armed <= 1'b1;
        end
      end
    end

    arm_while_idle :
    assert property (inject_arm |-> !armed || inject_applied)
    else $error("injection armed while another is armed");

    applied_while_armed :
    assert property (inject_applied |-> armed)
    else $error("injection applied with none armed, or applied twice");

    applied_once :
    assert property (inject_applied |=> !inject_applied)
    else $error("inject_applied longer than one cycle");
  end else begin : g_off
    logic unused_arm;

    assign unused_arm = inject_arm;

    silent_without_ecc :
    assert property (out_ecc == '0 && !inject_applied && ecc_event == '0)
    else $error("ECC output without ECC");
  end

endmodule
