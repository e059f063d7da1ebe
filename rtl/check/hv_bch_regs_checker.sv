// Assertions bound to hv_bch_regs: APB response, W1C interrupt status, enables and counters
module hv_bch_regs_checker
  import hv_pkg::APB_ADDR_W;
  import hv_pkg::APB_DATA_W;
  import hv_bch_pkg::*;
#(
    localparam int unsigned COUNTERS  = 5,
    localparam int unsigned COUNTER_W = 32
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,

    // Interrupt
    input logic [IRQ_SOURCES-1:0] irq_set,
    input logic [IRQ_SOURCES-1:0] irq_status,
    input logic [IRQ_SOURCES-1:0] irq_enable,

    // Events and counters in address order
    input logic                               enc_framing,
    input logic                               dec_framing,
    input logic                               codeword_sent,
    input logic                               outcome_fail,
    input logic                               clear_counters,
    input logic [COUNTERS-1:0][  COUNT_W-1:0] count_step,
    input logic [COUNTERS-1:0][COUNTER_W-1:0] count
);

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = REG_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_ENABLE = REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_CONTROL = REG_CONTROL[APB_ADDR_W-1:2];
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  logic [INDEX_W-1:0] index;
  logic mapped;
  logic completes;
  logic [IRQ_SOURCES-1:0] written_ones;

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  assign index = paddr[APB_ADDR_W-1:2];
  assign completes = psel && penable && pready;
  always_comb begin
    case (paddr & ~12'h003)
      REG_ID, REG_BUILD, REG_STATUS, REG_CONTROL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_MESSAGES,
          REG_CODEWORDS, REG_CORRECTED, REG_FAILED, REG_FRAMING:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end
  always_comb begin
    for (int s = 0; s < IRQ_SOURCES; s++) written_ones[s] = pwdata[s] && pstrb[s/8];
  end

  // Reset outputs
  reset_outputs_low :
  assert property (disable iff (1'b0) !rst_n |-> !pready && !pslverr && !irq && prdata == '0)
  else $error("APB or irq output active in reset");

  // APB
  ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  no_wait_state :
  assert property (psel && !penable |=> pready)
  else $error("transfer with a wait state");

  error_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  error_reads_zero :
  assert property (pslverr |-> prdata == '0)
  else $error("error response with read data");

  read_data_only_on_read :
  assert property (prdata != '0 |-> pready && !pwrite)
  else $error("prdata nonzero outside a completing read");

  error_on_unmapped :
  assert property (completes |-> pslverr == !mapped)
  else $error("offset 0x%03h: pslverr %0b", $sampled(paddr), $sampled(pslverr));

  control_reads_zero :
  assert property (completes && !pwrite && index == INDEX_CONTROL |-> prdata == '0)
  else $error("CONTROL read nonzero");

  // Interrupt sources
  fail_source :
  assert property (irq_set[IRQ_FAIL] == (codeword_sent && outcome_fail))
  else $error("FAIL interrupt source differs from a failed codeword sent");

  framing_source :
  assert property (irq_set[IRQ_FRAMING] == (enc_framing || dec_framing))
  else $error("FRAMING interrupt source differs from the framing events");

  // Interrupt status: W1C, with a source firing in the write's cycle winning
  for (genvar s = 0; s < IRQ_SOURCES; s++) begin : g_source
    logic clearing;
    assign clearing = completes && pwrite && index == INDEX_IRQ_STATUS && written_ones[s];

    source_sets :
    assert property (irq_set[s] |=> irq_status[s])
    else $error("interrupt source %0d fired and its bit is clear", s);

    written_one_clears :
    assert property (clearing && !irq_set[s] |=> !irq_status[s])
    else $error("W1C write left interrupt bit %0d set", s);

    bit_rises_by_source :
    assert property (!irq_status[s] && !irq_set[s] |=> !irq_status[s])
    else $error("interrupt bit %0d set without its source", s);

    bit_falls_by_write :
    assert property (irq_status[s] && !clearing |=> irq_status[s])
    else $error("interrupt bit %0d cleared without a W1C write", s);
  end

  enable_changes_by_write :
  assert property (!(completes && pwrite && index == INDEX_IRQ_ENABLE && pstrb[0]) |=> $stable(
      irq_enable
  ))
  else $error("IRQ_ENABLE changed without a write");

  irq_follows_status :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  // Counters: one step per event, saturating, never falling but by a clear
  clear_by_write :
  assert property (clear_counters == (completes && pwrite && index == INDEX_CONTROL &&
      pwdata[CONTROL_CLEAR_COUNTERS] && pstrb[0]))
  else $error("counter clear differs from a CLEAR_COUNTERS write");

  framing_counts_both :
  assert property (count_step[COUNTERS-1] == $past(COUNT_W'(enc_framing) + COUNT_W'(dec_framing)))
  else $error("FRAMING step differs from the framing events");

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    cleared :
    assert property (clear_counters |=> count[c] == '0)
    else $error("counter %0d not cleared", c);

    counts_step :
    assert property (!clear_counters && count[c] <= COUNTER_MAX - COUNTER_W'(count_step[c]) |=>
        count[c] == $past(
        count[c]
    ) + COUNTER_W'($past(
        count_step[c]
    )))
    else $error("counter %0d missed an event", c);

    saturates :
    assert property (!clear_counters && count[c] > COUNTER_MAX - COUNTER_W'(count_step[c]) |=>
        count[c] == COUNTER_MAX)
    else $error("counter %0d wrapped", c);

    never_falls :
    assert property (!clear_counters |=> count[c] >= $past(count[c]))
    else $error("counter %0d fell without a clear", c);
  end

endmodule
