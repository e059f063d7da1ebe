// Registers of the BCH outer codec: identification, activity, interrupts and five saturating event
// counters. The shared APB completer answers with no wait state from the value decoded in the setup
// phase, and writes take effect in the access phase, where a counter clear wins over an event.
module hv_bch_regs
  import hv_pkg::APB_ADDR_W;
  import hv_pkg::APB_DATA_W;
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_apb_if.completer apb,

    hv_bch_event_if.regs events,
    output logic irq
);

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned STEP_W = COUNT_W;

  localparam logic [INDEX_W-1:0] INDEX_ID = REG_ID[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_BUILD = REG_BUILD[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_CONTROL = REG_CONTROL[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = REG_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_ENABLE = REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_COUNTER_FIRST = REG_MESSAGES[APB_ADDR_W-1:2];

  // BUILD: largest W in 7:0, t in 11:8, buffer delay in 24:16
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    7'd0, 9'(BUFFER_DELAY), 4'd0, 4'(CORRECTABLE), 8'(MAX_INFO_WORDS)
  };

  // Counters in address order
  localparam int unsigned COUNTERS = 5;
  localparam int unsigned COUNT_MESSAGES = 0;
  localparam int unsigned COUNT_CODEWORDS = 1;
  localparam int unsigned COUNT_CORRECTED = 2;
  localparam int unsigned COUNT_FAILED = 3;
  localparam int unsigned COUNT_FRAMING = 4;

  function automatic logic [COUNTER_W-1:0] saturating_add(logic [COUNTER_W-1:0] value,
                                                          logic [STEP_W-1:0] step);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(step);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  logic [INDEX_W-1:0] address_index;
  logic register_mapped;
  logic [APB_DATA_W-1:0] register_value;

  logic clear_counters;
  logic [IRQ_SOURCES-1:0] irq_set;
  logic [COUNTERS-1:0][STEP_W-1:0] event_step;
  logic [COUNTERS-1:0][STEP_W-1:0] count_step;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

  hv_reg_access_if access ();
  hv_irq_if #(.SOURCES(IRQ_SOURCES)) interrupts ();

  hv_apb_completer u_apb (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb),
      .access(access)
  );

  // Address decode in the setup phase
  assign address_index = apb.paddr[APB_ADDR_W-1:2];

  always_comb begin
    register_mapped = 1'b1;
    register_value  = '0;
    case (address_index)
      INDEX_ID: register_value = BCH_ID;
      INDEX_BUILD: register_value = BUILD_VALUE;
      INDEX_STATUS: begin
        register_value[STATUS_ENC_ACTIVE] = events.enc_active;
        register_value[STATUS_DEC_ACTIVE] = events.dec_active;
      end
      INDEX_CONTROL: register_value = '0;
      INDEX_IRQ_STATUS: register_value[IRQ_SOURCES-1:0] = interrupts.status;
      INDEX_IRQ_ENABLE: register_value[IRQ_SOURCES-1:0] = interrupts.enable;
      default: begin
        register_mapped = 1'b0;
        for (int c = 0; c < COUNTERS; c++) begin
          if (address_index == INDEX_COUNTER_FIRST + INDEX_W'(c)) begin
            register_mapped = 1'b1;
            register_value  = count_q[c];
          end
        end
      end
    endcase
  end

  assign access.error = !register_mapped;
  assign access.read_value = register_value;
  assign access.late = 1'b0;
  assign access.late_value = '0;

  logic unused_access;
  assign unused_access = ^{access.setup, access.strobe};

  // Interrupt
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_FAIL] = events.codeword_sent && events.outcome.fail;
    irq_set[IRQ_FRAMING] = events.enc_framing || events.dec_framing;
  end

  assign interrupts.set = irq_set;
  assign irq = interrupts.irq;

  hv_irq_unit #(
      .SOURCES(IRQ_SOURCES),
      .STATUS_INDEX(INDEX_IRQ_STATUS),
      .ENABLE_INDEX(INDEX_IRQ_ENABLE)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .interrupts(interrupts)
  );

  // Statistics
  assign clear_counters = access.write && access.index == INDEX_CONTROL &&
      access.data[CONTROL_CLEAR_COUNTERS] && access.mask[CONTROL_CLEAR_COUNTERS];

  always_comb begin
    event_step = '0;
    event_step[COUNT_MESSAGES] = STEP_W'(events.message_sent);
    event_step[COUNT_CODEWORDS] = STEP_W'(events.codeword_sent);
    event_step[COUNT_CORRECTED] = events.codeword_sent ? events.outcome.count : '0;
    event_step[COUNT_FAILED] = STEP_W'(events.codeword_sent && events.outcome.fail);
    event_step[COUNT_FRAMING] = STEP_W'(events.enc_framing) + STEP_W'(events.dec_framing);
  end

  // The steps are registered before the adders because the framing events come straight from the
  // cw_in handshake, and that path through the 32-bit saturating adders missed the clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_step <= '0;
    end else begin
      count_step <= event_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < COUNTERS; c++) begin
      if (!rst_n || clear_counters) count_q[c] <= '0;
      else count_q[c] <= saturating_add(count_q[c], count_step[c]);
    end
  end

endmodule
