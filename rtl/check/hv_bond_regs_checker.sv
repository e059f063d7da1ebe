// Assertions on the shell registers: APB response, W1C interrupt status, enables and counters
module hv_bond_regs_checker
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter bit STATS_EN = 1'b1,
    localparam int unsigned COUNTERS = 2 * LANES,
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
    input logic [SHELL_IRQ_SOURCES-1:0] irq_set,
    input logic [SHELL_IRQ_SOURCES-1:0] irq_status,
    input logic [SHELL_IRQ_SOURCES-1:0] irq_enable,

    // Counters in address order, and their events
    input logic                               clear_counters,
    input logic [COUNTERS-1:0]                count_event,
    input logic [COUNTERS-1:0][COUNTER_W-1:0] count
);

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = SHELL_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_ENABLE = SHELL_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_COUNTER_FIRST = SHELL_LANE0_EARLY[APB_ADDR_W-1:2];
  localparam int unsigned MAPPED_WORDS = STATS_EN ? 32'(INDEX_COUNTER_FIRST) + COUNTERS :
      32'(INDEX_COUNTER_FIRST);
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  logic [INDEX_W-1:0] index;
  logic mapped;
  logic completes;
  logic [SHELL_IRQ_SOURCES-1:0] written_ones;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the primitive checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  assign index = paddr[APB_ADDR_W-1:2];
  assign mapped = 32'(index) < MAPPED_WORDS;
  assign completes = psel && penable && pready;
  always_comb begin
    for (int s = 0; s < SHELL_IRQ_SOURCES; s++) written_ones[s] = pwdata[s] && pstrb[s/8];
  end

  // Reset outputs
  reset_outputs_low :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !pready && !pslverr && !irq && prdata == '0)
  else $error("APB or irq output active in reset");

  // APB
  ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  no_wait_state :
  assert property (psel && !penable |=> pready)
  else $error("shell transfer with a wait state");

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
  else $error("offset 0x%03h: pslverr %0b", paddr, pslverr);

  // Interrupt status: W1C, with a source firing in the write's cycle winning
  for (genvar s = 0; s < SHELL_IRQ_SOURCES; s++) begin : g_source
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
  else $error("irq differs from SHELL_IRQ_STATUS and SHELL_IRQ_ENABLE");

  // Counters: one step per event, saturating, cleared with the instances' counters
  if (STATS_EN) begin : g_counters
    for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
      cleared :
      assert property (clear_counters |=> count[c] == '0)
      else $error("counter %0d not cleared", c);

      counts_event :
      assert property (!clear_counters && count_event[c] && count[c] != COUNTER_MAX |=>
          count[c] == $past(
          count[c]
      ) + 1'b1)
      else $error("counter %0d missed an event", c);

      saturates :
      assert property (!clear_counters && count[c] == COUNTER_MAX |=> count[c] == COUNTER_MAX)
      else $error("counter %0d wrapped", c);

      holds :
      assert property (!clear_counters && !count_event[c] |=> $stable(count[c]))
      else $error("counter %0d changed without an event", c);
    end
  end else begin : g_no_counters
    logic unused_events;
    assign unused_events = ^{clear_counters, count_event};

    absent :
    assert property (count == '0)
    else $error("counters present without the statistics option");
  end

endmodule
