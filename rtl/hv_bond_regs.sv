// Shell registers of the bonded block: lockstep fault, shell interrupts and framing counters.
// A transfer completes with no wait state. As in the instances' register file, the read value is
// taken in the setup phase and a write takes effect in the access phase, so that the counters clear
// in the cycle in which the instances clear theirs.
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
  localparam int unsigned STROBE_W = APB_DATA_W / 8;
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

  // Write data in the bytes under their strobes, the old value elsewhere
  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_value,
                                                        logic [APB_DATA_W-1:0] new_value,
                                                        logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic setup;
  logic respond_q;
  logic request_write_q;
  logic [INDEX_W-1:0] request_index_q;
  logic [APB_DATA_W-1:0] request_data_q;
  logic [STROBE_W-1:0] request_strobe_q;
  logic request_error_q;
  logic [APB_DATA_W-1:0] read_value_q;
  logic [APB_DATA_W-1:0] byte_mask;
  logic register_write;

  logic [INDEX_W-1:0] address_index;
  logic register_mapped;
  logic [APB_DATA_W-1:0] register_value;

  logic [SHELL_IRQ_SOURCES-1:0] irq_set;
  logic [SHELL_IRQ_SOURCES-1:0] irq_clear;
  logic [SHELL_IRQ_SOURCES-1:0] irq_status_q;
  logic [SHELL_IRQ_SOURCES-1:0] irq_status_d;
  logic [SHELL_IRQ_SOURCES-1:0] irq_enable_q;
  logic [SHELL_IRQ_SOURCES-1:0] irq_enable_d;
  logic irq_q;

  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count;

  logic unused_inputs;
  assign unused_inputs = ^apb.pprot;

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
      INDEX_IRQ_STATUS: register_value[SHELL_IRQ_SOURCES-1:0] = irq_status_q;
      INDEX_IRQ_ENABLE: register_value[SHELL_IRQ_SOURCES-1:0] = irq_enable_q;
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

  // Transfer control
  assign setup = apb.psel && !apb.penable && !respond_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      respond_q <= 1'b0;
      request_write_q <= 1'b0;
      request_index_q <= '0;
      request_data_q <= '0;
      request_strobe_q <= '0;
      request_error_q <= 1'b0;
      read_value_q <= '0;
    end else if (setup) begin
      respond_q <= 1'b1;
      request_write_q <= apb.pwrite;
      request_index_q <= address_index;
      request_data_q <= apb.pwdata;
      request_strobe_q <= apb.pstrb;
      request_error_q <= !register_mapped;
      read_value_q <= apb.pwrite || !register_mapped ? '0 : register_value;
    end else if (respond_q) begin
      respond_q <= 1'b0;
      request_error_q <= 1'b0;
      read_value_q <= '0;
    end
  end

  // Outputs are forced low in the cycle rst_n is first sampled low.
  assign apb.pready = rst_n && respond_q;
  assign apb.pslverr = apb.pready && request_error_q;
  assign apb.prdata = apb.pready ? read_value_q : '0;
  assign irq = rst_n && irq_q;

  // Writes take effect in the access phase
  always_comb begin
    for (int b = 0; b < STROBE_W; b++) byte_mask[b*8+:8] = {8{request_strobe_q[b]}};
  end

  assign register_write = respond_q && request_write_q && !request_error_q;

  // Interrupt
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_LOCKSTEP] = events.fault_set;
    irq_set[IRQ_LANE0_EARLY] = events.written[0].early;
    irq_set[IRQ_LANE0_MISSING] = events.written[0].missing;
    irq_set[IRQ_LANE1_EARLY] = events.written[1].early;
    irq_set[IRQ_LANE1_MISSING] = events.written[1].missing;
  end

  always_comb begin
    irq_clear = '0;
    irq_enable_d = irq_enable_q;
    if (register_write && request_index_q == INDEX_IRQ_STATUS) begin
      irq_clear = request_data_q[SHELL_IRQ_SOURCES-1:0] & byte_mask[SHELL_IRQ_SOURCES-1:0];
    end
    if (register_write && request_index_q == INDEX_IRQ_ENABLE) begin
      irq_enable_d =
          SHELL_IRQ_SOURCES'(merge_bytes(APB_DATA_W'(irq_enable_q), request_data_q, byte_mask));
    end
  end

  // A source firing in the cycle of its W1C write keeps its bit set.
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= SHELL_IRQ_ENABLE_RESET;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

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
