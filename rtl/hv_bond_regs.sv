// Shell registers of the bonded block: lockstep fault, shell interrupts and framing counters.
// They share the APB completer and the interrupt unit of the instances' register file, so a
// transfer completes with no wait state, the read value is taken in the setup phase and a write
// takes effect in the access phase. The counters therefore clear in the cycle in which the
// instances clear theirs.
module hv_bond_regs
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter bit STATS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    hv_apb_if.completer apb,

    hv_bond_event_if.regs events,

    input  logic [LANES-1:0] lane_irq,
    output logic             irq
);

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned COUNTER_W = 32;

  localparam logic [INDEX_W-1:0] INDEX_STATUS = SHELL_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_FAULT = SHELL_FAULT[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = SHELL_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_ENABLE = SHELL_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_COUNTER_FIRST = SHELL_LANE0_EARLY[APB_ADDR_W-1:2];

  // Counters in address order, each with the interrupt source of the same flag
  localparam int unsigned COUNTERS = 4;
  localparam int unsigned COUNT_LANE0_EARLY = 0;
  localparam int unsigned COUNT_LANE0_MISSING = 1;
  localparam int unsigned COUNT_LANE1_EARLY = 2;
  localparam int unsigned COUNT_LANE1_MISSING = 3;

  logic [INDEX_W-1:0] address_index;
  logic register_mapped;
  logic [APB_DATA_W-1:0] register_value;

  logic [SHELL_IRQ_SOURCES-1:0] irq_set;

  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count;

  hv_reg_access_if access ();
  hv_irq_if #(.SOURCES(SHELL_IRQ_SOURCES)) interrupts ();

  hv_apb_completer u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .access(access)
  );

  // Address decode in the setup phase
  assign address_index = apb.paddr[APB_ADDR_W-1:2];

  always_comb begin
    register_mapped = 1'b1;
    register_value  = '0;
    case (address_index)
      INDEX_STATUS: begin
        register_value[STATUS_LOCKSTEP_FAULT] = events.fault;
        register_value[STATUS_LANE0_IRQ] = lane_irq[0];
        register_value[STATUS_LANE1_IRQ] = lane_irq[1];
      end
      INDEX_FAULT: register_value[LOCKSTEP_GROUPS-1:0] = events.fault_groups;
      INDEX_IRQ_STATUS: register_value[SHELL_IRQ_SOURCES-1:0] = interrupts.status;
      INDEX_IRQ_ENABLE: register_value[SHELL_IRQ_SOURCES-1:0] = interrupts.enable;
      default: begin
        register_mapped = 1'b0;
        for (int c = 0; c < COUNTERS; c++) begin
          if (address_index == INDEX_COUNTER_FIRST + INDEX_W'(c)) begin
            register_mapped = STATS_EN;
            register_value  = count[c];
          end
        end
      end
    endcase
  end

  assign access.error = !register_mapped;
  assign access.read_value = register_value;
  assign access.late = 1'b0;
  assign access.late_value = '0;

  // No RAM to start in the setup phase, and no strobe but the interrupt unit's byte mask
  logic unused_access;
  assign unused_access = ^{access.setup, access.strobe};

  // Interrupt
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_LOCKSTEP] = events.fault_set;
    irq_set[IRQ_LANE0_EARLY] = events.written[0].early;
    irq_set[IRQ_LANE0_MISSING] = events.written[0].missing;
    irq_set[IRQ_LANE1_EARLY] = events.written[1].early;
    irq_set[IRQ_LANE1_MISSING] = events.written[1].missing;
  end

  assign interrupts.set = irq_set;
  assign irq = interrupts.irq;

  hv_irq_unit #(
      .SOURCES(SHELL_IRQ_SOURCES),
      .STATUS_INDEX(INDEX_IRQ_STATUS),
      .ENABLE_INDEX(INDEX_IRQ_ENABLE),
      .ENABLE_RESET(SHELL_IRQ_ENABLE_RESET)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .interrupts(interrupts)
  );

  // Statistics
  always_comb begin
    count_event = '0;
    count_event[COUNT_LANE0_EARLY] = events.written[0].early;
    count_event[COUNT_LANE0_MISSING] = events.written[0].missing;
    count_event[COUNT_LANE1_EARLY] = events.written[1].early;
    count_event[COUNT_LANE1_MISSING] = events.written[1].missing;
  end

  if (STATS_EN) begin : g_counters
    logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

    always_ff @(posedge clk) begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (!rst_n || events.clear_counters) count_q[c] <= '0;
        else if (count_event[c] && count_q[c] != '1) count_q[c] <= count_q[c] + 1'b1;
      end
    end

    assign count = count_q;
  end else begin : g_no_counters
    logic unused_counts;
    assign unused_counts = ^{count_event, events.clear_counters};
    assign count = '0;
  end

endmodule
