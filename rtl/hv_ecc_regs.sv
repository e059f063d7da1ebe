// Window memory ECC registers: the two event counters, the capture of the first uncorrectable
// word, the sticky fatal status and the injection handshake with the stage chain.
//
// We register the stages' event pulses as they arrive, and in the next cycle add the number of
// stages with each event to its counter and take the lowest stage's place into the capture. An
// injection write is checked in its APB setup phase, so a refused one can return PSLVERR, and an
// accepted arming write sends one arm pulse to the chain. The fields then stay on the chain
// unchanged until a stage reports the injection applied.
module hv_ecc_regs
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    localparam int unsigned STROBE_W = APB_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    hv_ecc_if.registers ecc,

    // ECC_INJECT write, checked in the setup phase and applied in the access phase
    input  logic [APB_DATA_W-1:0] setup_data,
    input  logic [  STROBE_W-1:0] setup_strobe,
    output logic                  inject_refused,
    input  logic                  inject_write,
    input  logic [APB_DATA_W-1:0] write_data,
    input  logic [  STROBE_W-1:0] write_strobe,

    // CTRL
    input logic clear_counters,
    input logic clear_capture,

    // Register words
    output logic [APB_DATA_W-1:0] corrected_word,
    output logic [APB_DATA_W-1:0] uncorrectable_word,
    output logic [APB_DATA_W-1:0] capture_word,
    output logic [APB_DATA_W-1:0] inject_word,
    output logic                  fatal,

    // Interrupt sources
    output logic irq_corrected,
    output logic irq_uncorrectable,
    output logic irq_fatal
);

  localparam int unsigned COUNTER_W = 32;

  // ECC_INJECT as software sees it
  typedef struct packed {
    logic [1:0] reserved_high;
    logic [ECC_BIT_W-1:0] second_bit;
    logic [1:0] reserved_low;
    logic [ECC_BIT_W-1:0] first_bit;
    logic [ECC_BANK_W-1:0] bank;
    logic [STAGE_INDEX_W-1:0] stage;
    logic [1:0] memory;
    logic double_flip;
    logic arm;
  } inject_word_t;

  // ECC_CAPTURE as software sees it
  typedef struct packed {
    logic [APB_DATA_W-ECC_ADDRESS_W-16-1:0] reserved_high;
    logic [ECC_ADDRESS_W-1:0] address;
    logic [ECC_BANK_W-1:0] bank;
    logic [STAGE_INDEX_W-1:0] stage;
    logic reserved_low;
    ecc_memory_e memory;
    logic valid;
  } capture_word_t;

  // Place of an uncorrectable word
  typedef struct packed {
    ecc_memory_e memory;
    logic [ECC_BANK_W-1:0] bank;
    logic [ECC_ADDRESS_W-1:0] address;
  } place_t;

  typedef struct packed {
    logic valid;
    logic [STAGE_INDEX_W-1:0] stage;
    place_t place;
  } capture_t;

  // Write data in the bytes under their strobes, the stored fields elsewhere
  function automatic inject_word_t merge_bytes(inject_word_t old_word, logic [APB_DATA_W-1:0] data,
                                               logic [STROBE_W-1:0] strobe);
    logic [APB_DATA_W-1:0] mask;
    for (int b = 0; b < STROBE_W; b++) mask[b*8+:8] = {8{strobe[b]}};
    return (old_word & ~mask) | (data & mask);
  endfunction

  function automatic logic [COUNTER_W-1:0] saturating_add(logic [COUNTER_W-1:0] value,
                                                          logic [STAGE_COUNT_W-1:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  function automatic logic [STAGE_COUNT_W-1:0] count_stages(logic [STAGES-1:0] flags);
    logic [STAGE_COUNT_W-1:0] count = '0;
    for (int s = 0; s < STAGES; s++) count += STAGE_COUNT_W'(flags[s]);
    return count;
  endfunction

  // A place exists when its stage is built and its bank exists in its memory
  function automatic logic place_exists(logic [STAGE_INDEX_W-1:0] stage, logic [1:0] memory,
                                        logic [ECC_BANK_W-1:0] bank);
    logic bank_exists;
    case (memory)
      2'(ECC_WINDOW): bank_exists = 32'(bank) < ECC_WINDOW_BANKS;
      2'(ECC_RECORD): bank_exists = 32'(bank) < RECORD_CODEWORDS;
      2'(ECC_CONTROL): bank_exists = 32'(bank) < CONTROL_CODEWORDS;
      default: bank_exists = 1'b0;
    endcase
    return 32'(stage) < STAGES && bank_exists;
  endfunction

  // Injection
  ecc_inject_t inject_q;
  logic armed_q;
  logic arm_q;
  inject_word_t current;
  inject_word_t proposed;
  inject_word_t written;

  always_comb begin
    current = '0;
    current.arm = armed_q;
    current.double_flip = inject_q.double_flip;
    current.memory = 2'(inject_q.memory);
    current.stage = inject_q.stage;
    current.bank = inject_q.bank;
    current.first_bit = inject_q.first_bit;
    current.second_bit = inject_q.second_bit;
  end

  // The fields only change on an accepted write, so the word checked in the setup phase is the
  // one written in the access phase.
  assign proposed = merge_bytes(current, setup_data, setup_strobe);
  assign written = merge_bytes(current, write_data, write_strobe);
  assign inject_refused = armed_q || !place_exists(proposed.stage, proposed.memory, proposed.bank);

  logic unused_word_bits;
  assign unused_word_bits = ^{
      proposed.reserved_high,
      proposed.second_bit,
      proposed.reserved_low,
      proposed.first_bit,
      proposed.double_flip,
      proposed.arm,
      written.reserved_high,
      written.reserved_low
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_q <= '0;
      armed_q <= 1'b0;
      arm_q <= 1'b0;
    end else begin
      arm_q <= inject_write && written.arm;
      if (inject_write) begin
        inject_q.stage <= written.stage;
        inject_q.memory <= ecc_memory_e'(written.memory);
        inject_q.bank <= written.bank;
        inject_q.first_bit <= written.first_bit;
        inject_q.second_bit <= written.second_bit;
        inject_q.double_flip <= written.double_flip;
        armed_q <= written.arm;
      end else if (ecc.inject_applied) begin
        armed_q <= 1'b0;
      end
    end
  end

  assign ecc.inject_arm = arm_q;
  assign ecc.inject = inject_q;
  assign inject_word = current;

  // Stage events
  logic   [STAGES-1:0] corrected_q;
  logic   [STAGES-1:0] uncorrectable_q;
  logic   [STAGES-1:0] fatal_q;
  place_t [STAGES-1:0] place_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_q <= '0;
      uncorrectable_q <= '0;
      fatal_q <= '0;
    end else begin
      for (int s = 0; s < STAGES; s++) begin
        corrected_q[s] <= ecc.events[s].corrected;
        uncorrectable_q[s] <= ecc.events[s].uncorrectable;
        fatal_q[s] <= ecc.events[s].fatal;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STAGES; s++) begin
      if (ecc.events[s].uncorrectable) begin
        place_q[s].memory <= ecc.events[s].memory;
        place_q[s].bank <= ecc.events[s].bank;
        place_q[s].address <= ecc.events[s].address;
      end
    end
  end

  // Counters. The events registered in the cycle of a clear belong to that cycle and are dropped.
  logic drop_q;
  logic [COUNTER_W-1:0] corrected_count_q;
  logic [COUNTER_W-1:0] uncorrectable_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) drop_q <= 1'b0;
    else drop_q <= clear_counters;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_counters) begin
      corrected_count_q <= '0;
      uncorrectable_count_q <= '0;
    end else if (!drop_q) begin
      corrected_count_q <= saturating_add(corrected_count_q, count_stages(corrected_q));
      uncorrectable_count_q <= saturating_add(uncorrectable_count_q, count_stages(uncorrectable_q));
    end
  end

  assign corrected_word = corrected_count_q;
  assign uncorrectable_word = uncorrectable_count_q;

  // Capture, lowest stage first
  logic [STAGES-1:0] lowest;
  capture_t pick;
  capture_t capture_q;

  assign lowest = uncorrectable_q & (~uncorrectable_q + 1'b1);

  always_comb begin
    logic [ STAGE_INDEX_W-1:0] stage;
    logic [$bits(place_t)-1:0] place;
    stage = '0;
    place = '0;
    for (int s = 0; s < STAGES; s++) begin
      stage |= STAGE_INDEX_W'(s) & {STAGE_INDEX_W{lowest[s]}};
      place |= place_q[s] & {$bits(place_t) {lowest[s]}};
    end
    pick.valid = |uncorrectable_q;
    pick.stage = stage;
    pick.place = place;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_capture) capture_q <= '0;
    else if (!capture_q.valid) capture_q <= pick;
  end

  always_comb begin
    capture_word_t word;
    word = '0;
    word.valid = capture_q.valid;
    word.memory = capture_q.place.memory;
    word.stage = capture_q.stage;
    word.bank = capture_q.place.bank;
    word.address = capture_q.place.address;
    capture_word = word;
  end

  // Fatal, until reset
  logic fatal_status_q;

  always_ff @(posedge clk) begin
    if (!rst_n) fatal_status_q <= 1'b0;
    else if (|fatal_q) fatal_status_q <= 1'b1;
  end

  assign fatal = fatal_status_q;

  assign irq_corrected = |corrected_q;
  assign irq_uncorrectable = |uncorrectable_q;
  assign irq_fatal = |fatal_q;

endmodule
