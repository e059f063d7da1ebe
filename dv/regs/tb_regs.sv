// Directed self-check of the register file

module tb_regs;
  import hv_pkg::*;

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned TIMEOUT_CYCLES = 100000;
  localparam int unsigned COMMIT_LIMIT = 4096;
  localparam int unsigned MAX_WAIT_STATES = 2;
  localparam int unsigned UNITS = 2;
  localparam int unsigned FULL = 0;
  localparam int unsigned MINIMAL = 1;

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAGES_SKIPPED = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE = 12'h800;
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned CORRECTED_ONES = 9;
  localparam int unsigned CORRECTED_ZEROS = 10;
  localparam int unsigned STAGES_SKIPPED = 11;
  localparam int unsigned DEC_EVENT_BITS = 5 + STAGE_COUNT_W;
  localparam logic [APB_DATA_W-1:0] COUNTER_MAX = 32'hFFFF_FFFF;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4856_4643;
`ifdef HV_LAYOUT
  localparam logic [APB_DATA_W-1:0] BUILD_ALL_OPTIONS = 32'h7BFC_1F30;
  localparam logic [APB_DATA_W-1:0] BUILD_NO_OPTIONS = 32'h5B0C_1F30;
`else
  localparam logic [APB_DATA_W-1:0] BUILD_ALL_OPTIONS = 32'h7FFC_3F90;
  localparam logic [APB_DATA_W-1:0] BUILD_NO_OPTIONS = 32'h5F0C_3F90;
`endif
  localparam logic [APB_DATA_W-1:0] CTRL_COMMIT = 32'h1;
  localparam logic [APB_DATA_W-1:0] CTRL_CLEAR_COUNTERS = 32'h2;
  localparam logic [APB_DATA_W-1:0] STATUS_ACTIVE_BANK = 32'h1;
  localparam logic [APB_DATA_W-1:0] STATUS_PENDING = 32'h2;
  localparam logic [APB_DATA_W-1:0] STATUS_INACTIVE_LOCKED = 32'h4;
  localparam logic [APB_DATA_W-1:0] STATUS_COMMIT_ERROR = 32'h8;
  localparam logic [APB_DATA_W-1:0] IRQ_ENABLE_RESET = 32'hDDE;
  localparam logic [APB_DATA_W-1:0] IRQ_ENABLE_RESET_NO_ECC = 32'h1DE;
  localparam logic [APB_DATA_W-1:0] IRQ_ALL = 32'hFFF;
  localparam logic [APB_DATA_W-1:0] IRQ_ALL_NO_ECC = 32'h1FF;

  // Interrupt bits
  localparam int unsigned IRQ_COMMIT_DONE = 0;
  localparam int unsigned IRQ_COMMIT_FAIL = 1;
  localparam int unsigned IRQ_DEC_INVALID = 2;
  localparam int unsigned IRQ_DEC_UNCORRECTABLE = 5;
  localparam int unsigned IRQ_ECC_CORRECTED = 9;
  localparam int unsigned IRQ_ECC_UNCORRECTABLE = 10;
  localparam int unsigned IRQ_ECC_FATAL = 11;

  // Window memory ECC
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORRECTED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORRECT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CAPTURE = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_INJECT = 12'h06C;
  localparam logic [APB_DATA_W-1:0] CTRL_CLEAR_ECC_CAPTURE = 32'h4;
  localparam int unsigned STATUS_ECC_FATAL = 4;
  localparam int unsigned ECC_MEMORIES = 3;
  localparam int MEMORY_WINDOW = 0;
  localparam int MEMORY_RECORD = 1;
  localparam int MEMORY_CONTROL = 2;
  localparam int unsigned ECC_ROUNDS = 40;
  // Cycles from a stage's event pulse to the counters, the capture and the interrupt
  localparam int unsigned ECC_REGISTER_LATENCY = 2;
`ifdef HV_LAYOUT
  localparam int unsigned WINDOW_BANKS = 96;
  localparam int unsigned RECORD_BANKS = 16;
`else
  localparam int unsigned WINDOW_BANKS = 144;
  localparam int unsigned RECORD_BANKS = 28;
`endif

  // Table words
  localparam int unsigned CFG_WORD = 0;
  localparam int unsigned DELAY_FIRST_WORD = 1;
  localparam int unsigned ROTATION_FIRST_WORD = 19;
  localparam int unsigned ROTATIONS_PER_WORD = 6;
  localparam int unsigned UNUSED_WORD = 31;

  // Legal delay pattern: one zero and two nonzero delays per column, or three nonzero
  localparam int unsigned FIRST_DELAY = 13;
  localparam int unsigned SECOND_DELAY = 26;
  localparam int unsigned THIRD_DELAY = 39;
  localparam int unsigned INFO_COLUMN = 2;

  // Irregular profiles
  localparam int unsigned ABSENT = 31;
  localparam int unsigned MIN_SPACING = 12;
  localparam int unsigned MIN_DEGREE = 2;
  localparam int unsigned RULE_SUPPORTED = 1;
  localparam int unsigned RULE_BANKING = 4;
  localparam int unsigned RULE_PARITY_PRESENT = 5;
  localparam int unsigned RULE_COLUMN_DEGREE = 6;
  localparam int unsigned RULE_ROW_DEGREE = 7;
  localparam int unsigned RANDOM_COMMITS = 24;

  typedef struct {
    bit enable;
    int ksel;
    int modulus;
    int offset;
    int soft_shift;
    bit gate;
    int mother[ROWS][MAX_COLUMNS];
    int rotation[ROWS][MAX_COLUMNS];
  } profile_image_t;

  typedef profile_image_t bank_image_t[PROFILES];

  logic clk;
  logic rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic psel[UNITS];
  logic [APB_DATA_W-1:0] prdata[UNITS];
  logic pready[UNITS];
  logic pslverr[UNITS];
  logic irq[UNITS];

  hv_table_if dec_table ();
  hv_table_if enc_table ();
  hv_bank_if dec_bank ();
  hv_bank_if enc_bank ();
  hv_event_if dec_events ();
  hv_event_if corrected_events ();
  hv_event_if enc_events ();

  hv_table_if minimal_dec_table ();
  hv_table_if minimal_enc_table ();
  hv_bank_if minimal_dec_bank ();
  hv_bank_if minimal_enc_bank ();
  hv_event_if minimal_dec_events ();
  hv_event_if minimal_corrected_events ();
  hv_event_if minimal_enc_events ();
  hv_ecc_if ecc ();
  hv_ecc_if minimal_ecc ();

  // Every option, and none
  hv_regs #(
      .ENCODER_EN(1),
      .STATS_EN(1),
      .SHORTENING_EN(1),
      .ECC_EN(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel[FULL]),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata[FULL]),
      .pready(pready[FULL]),
      .pslverr(pslverr[FULL]),
      .irq(irq[FULL]),
      .dec_table(dec_table),
      .enc_table(enc_table),
      .dec_bank(dec_bank),
      .enc_bank(enc_bank),
      .dec_events(dec_events),
      .corrected_events(corrected_events),
      .enc_events(enc_events),
      .ecc(ecc)
  );

  hv_regs #(
      .ENCODER_EN(0),
      .STATS_EN(0),
      .SHORTENING_EN(0),
      .SOFT_EN(0),
      .ECC_EN(0)
  ) dut_minimal (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel[MINIMAL]),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata[MINIMAL]),
      .pready(pready[MINIMAL]),
      .pslverr(pslverr[MINIMAL]),
      .irq(irq[MINIMAL]),
      .dec_table(minimal_dec_table),
      .enc_table(minimal_enc_table),
      .dec_bank(minimal_dec_bank),
      .enc_bank(minimal_enc_bank),
      .dec_events(minimal_dec_events),
      .corrected_events(minimal_corrected_events),
      .enc_events(minimal_enc_events),
      .ecc(minimal_ecc)
  );

  int unsigned checks;
  int unsigned failures;
  int unsigned cycle;
  int unsigned wait_states_seen[2][2];
  logic [APB_DATA_W-1:0] shadow[BANKS][PROFILES][PROFILE_WORDS];
  logic [APB_DATA_W-1:0] expected_count[COUNTERS];
  int unsigned last_commit_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "timeout after %0d cycles", TIMEOUT_CYCLES);
  end

  // Window memory ECC
  logic [APB_DATA_W-1:0] expected_ecc_corrected;
  logic [APB_DATA_W-1:0] expected_ecc_uncorrect;
  int unsigned arm_pulses;
  int unsigned minimal_arm_pulses;
  ecc_inject_t arm_fields;

  always @(posedge clk) begin
    if (rst_n && ecc.inject_arm) begin
      arm_pulses++;
      arm_fields = ecc.inject;
    end
    if (rst_n && minimal_ecc.inject_arm) minimal_arm_pulses++;
  end

  // The testbench's tasks and functions are static methods of a class, because Verilator compiles
  // each of them once there, while it copies a module's task into every call. The tests that force
  // counters, and their callers, stay in the module, because Verilator takes no force of a register
  // from a class.
  class regs_test;
    // Checks
    static function automatic void check(bit ok, string what);
      checks++;
      if (!ok) begin
        failures++;
        $display("ERROR at cycle %0d: %s", cycle, what);
      end
    endfunction

    // Code arithmetic from the specification
    static function automatic int columns_of_ksel(int ksel);
      return 6 * (ksel + 1);
    endfunction

    static function automatic int delta_of_ksel(int ksel);
      return SLOT_SYMBOLS / columns_of_ksel(ksel);
    endfunction

    static function automatic bit supported(int ksel);
      return SLOT_SYMBOLS % columns_of_ksel(ksel) == 0 && columns_of_ksel(ksel) % LANE_GROUPS == 0;
    endfunction

    static function automatic int parity_of(int ksel, int row);
      return (columns_of_ksel(ksel) / LANE_GROUPS) * (LANE_GROUPS - 2 + row) - 1;
    endfunction

    static function automatic int parity_row_of(int ksel, int column);
      for (int row = 0; row < ROWS; row++) begin
        if (parity_of(ksel, row) == column) return row;
      end
      return -1;
    endfunction

    // APB master
    static task automatic apb_transfer(input int unit, input bit write,
                                       input logic [APB_ADDR_W-1:0] address,
                                       input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                                       output logic [APB_DATA_W-1:0] read_data, output logic error);
      int waits;
      @(negedge clk);
      psel[unit] = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = data;
      pstrb = write ? strobe : 4'h0;
      pprot = 3'($urandom);
      @(negedge clk);
      penable = 1'b1;
      waits   = 0;
      while (!pready[unit]) begin
        waits++;
        if (waits > MAX_WAIT_STATES) begin
          check(0, $sformatf("more than %0d wait states at 0x%03h", MAX_WAIT_STATES, address));
          break;
        end
        @(negedge clk);
      end
      read_data = prdata[unit];
      error = pslverr[unit];
      if (waits > wait_states_seen[address[APB_ADDR_W-1]][write]) begin
        wait_states_seen[address[APB_ADDR_W-1]][write] = waits;
      end
      @(posedge clk);
      psel[unit] <= 1'b0;
      penable <= 1'b0;
    endtask

    static task automatic write_word(
        input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data,
        input logic [3:0] strobe = 4'hF, input bit expect_error = 0, input int unit = FULL);
      logic [APB_DATA_W-1:0] read_data;
      logic error;
      apb_transfer(unit, 1'b1, address, data, strobe, read_data, error);
      check(error == expect_error, $sformatf(
            "write 0x%03h: pslverr %0b, expected %0b", address, error, expect_error));
      check(read_data == '0, $sformatf("write 0x%03h: prdata 0x%08h", address, read_data));
    endtask

    static task automatic read_word(input logic [APB_ADDR_W-1:0] address,
                                    output logic [APB_DATA_W-1:0] read_data,
                                    input bit expect_error = 0, input int unit = FULL);
      logic error;
      apb_transfer(unit, 1'b0, address, '0, '0, read_data, error);
      check(error == expect_error, $sformatf(
            "read 0x%03h: pslverr %0b, expected %0b", address, error, expect_error));
    endtask

    static task automatic expect_word(input logic [APB_ADDR_W-1:0] address,
                                      input logic [APB_DATA_W-1:0] expected,
                                      input bit expect_error = 0, input int unit = FULL);
      logic [APB_DATA_W-1:0] read_data;
      read_word(address, read_data, expect_error, unit);
      check(read_data === expected, $sformatf(
            "read 0x%03h: 0x%08h, expected 0x%08h", address, read_data, expected));
    endtask

    static function automatic logic [APB_ADDR_W-1:0] table_address(int bank, int profile, int word);
      return ADDR_TABLE + APB_ADDR_W'(bank * 'h400 + profile * 'h80 + word * 4);
    endfunction

    static function automatic logic [APB_ADDR_W-1:0] counter_address(int counter);
      return ADDR_COUNTERS + APB_ADDR_W'(counter * 4);
    endfunction

    static function automatic logic [APB_DATA_W-1:0] status_error(int profile, int rule);
      return STATUS_COMMIT_ERROR | APB_DATA_W'(profile << 8) | APB_DATA_W'(rule << 12);
    endfunction

    static task automatic write_table(int bank, int profile, int word, logic [APB_DATA_W-1:0] data,
                                      logic [3:0] strobe = 4'hF);
      write_word(table_address(bank, profile, word), data, strobe);
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) shadow[bank][profile][word][b*8+:8] = data[b*8+:8];
      end
    endtask

    // Profile images
    static function automatic profile_image_t legal_profile(int ksel, int modulus, int offset,
                                                            int variant);
      profile_image_t image;
      int delta;
      int delay[ROWS];
      int zero_row;
      int room;
      image.enable = 1;
      image.ksel = ksel;
      image.modulus = modulus;
      image.offset = offset;
      image.soft_shift = (offset + variant) % (MAX_SOFT_SHIFT + 1);
      image.gate = (offset + variant) % 3 == 1;
      delta = delta_of_ksel(ksel);
      for (int k = 0; k < MAX_COLUMNS; k++) begin
        if (k < columns_of_ksel(ksel)) begin
          zero_row = parity_row_of(ksel, k);
          if (zero_row < 0 && modulus > THIRD_DELAY && k % 2 == 1) begin
            for (int j = 0; j < ROWS; j++) delay[(j+k)%ROWS] = FIRST_DELAY * (j + 1);
          end else begin
            if (zero_row < 0) zero_row = (k + variant) % ROWS;
            delay[zero_row] = 0;
            delay[(zero_row+1+k%2)%ROWS] = FIRST_DELAY;
            delay[(zero_row+2-k%2)%ROWS] = SECOND_DELAY;
          end
          for (int j = 0; j < ROWS; j++) begin
            room = (255 - delay[j]) / modulus;
            image.mother[j][k] = delay[j] + modulus * ((3 * j + k + variant) % (room + 1));
            image.rotation[j][k] = (5 * j + k + variant) % delta;
          end
        end else begin
          // Entries past K are ignored, so they hold values that would break every rule
          for (int j = 0; j < ROWS; j++) begin
            image.mother[j][k]   = 255 - k - j;
            image.rotation[j][k] = 31;
          end
        end
      end
      return image;
    endfunction

    static function automatic profile_image_t disabled_profile(int variant);
      profile_image_t image;
      image = legal_profile(3, 29, 0, variant);
      image.enable = 0;
      image.modulus = 0;
      image.mother[0][0] = 7;
      image.rotation[0][0] = 31;
      return image;
    endfunction

    // K of profile p in the irregular tests: every K of the build in turn
    static function automatic int irregular_ksel(int profile);
      return supported(profile % 4) ? profile % 4 : 3;
    endfunction

    // Every other information column and parity column 1 lose one entry
    static function automatic profile_image_t irregular_profile(int ksel, int offset, int variant);
      profile_image_t image;
      image = legal_profile(ksel, 29, offset, variant);
      for (int k = 0; k < columns_of_ksel(ksel); k++) begin
        if (parity_row_of(ksel, k) < 0 && k % 2 == variant % 2) begin
          image.rotation[(k+variant)%ROWS][k] = ABSENT;
        end
      end
      image.rotation[2][parity_of(ksel, 1)] = ABSENT;
      return image;
    endfunction

    // Check row `row` keeps only column 0 and its own parity column
    static function automatic profile_image_t sparse_row_profile(int ksel, int offset, int variant,
                                                                 int row);
      profile_image_t image;
      image = legal_profile(ksel, 29, offset, variant);
      for (int k = 1; k < columns_of_ksel(ksel); k++) begin
        if (k != parity_of(ksel, row)) image.rotation[row][k] = ABSENT;
      end
      return image;
    endfunction

    // The first rule that an enabled profile breaks, or 0, checked as the specification states them
    static function automatic int first_failing_rule(profile_image_t image);
      int columns;
      int parity;
      int difference;
      int present;
      int delay[ROWS][MAX_COLUMNS];
      if (!image.enable) return 0;

      // Rule 1
      if (!supported(
              image.ksel
          ) || image.modulus < 2 || image.modulus > MAX_MEMORY + 1 ||
              image.soft_shift > MAX_SOFT_SHIFT) begin
        return 1;
      end
      columns = columns_of_ksel(image.ksel);
      for (int j = 0; j < ROWS; j++) begin
        for (int k = 0; k < columns; k++) begin
          if (image.rotation[j][k] >= delta_of_ksel(
                  image.ksel
              ) && image.rotation[j][k] != ABSENT) begin
            return 1;
          end
          delay[j][k] = image.mother[j][k] % image.modulus;
        end
      end

      // Rule 2
      for (int i = 0; i < ROWS; i++) begin
        parity = parity_of(image.ksel, i);
        for (int j = 0; j < ROWS; j++) begin
          if ((j == i) != (delay[j][parity] == 0)) return 2;
        end
      end

      // Rule 3
      for (int k = 0; k < columns; k++) begin
        for (int j = 0; j < ROWS; j++) begin
          if (delay[j][k] != 0 && delay[j][k] < MIN_SPACING) return 3;
          for (int other = j + 1; other < ROWS; other++) begin
            difference = delay[j][k] > delay[other][k] ? delay[j][k] - delay[other][k]
                : delay[other][k] - delay[j][k];
            if (delay[j][k] != 0 && delay[other][k] != 0 && difference < MIN_SPACING) return 3;
          end
        end
      end

      // Rule 4
      for (int k = 0; k < columns; k++) begin
        for (int j = 0; j < ROWS; j++) begin
          if (delay[j][k] % 4 == 0 && delay[j][k] != 0) return 4;
          for (int other = j + 1; other < ROWS; other++) begin
            if (delay[j][k] % 4 == delay[other][k] % 4) return 4;
          end
        end
      end

      // Rule 5
      for (int i = 0; i < ROWS; i++) begin
        if (image.rotation[i][parity_of(image.ksel, i)] == ABSENT) return 5;
      end

      // Rule 6
      for (int k = 0; k < columns; k++) begin
        present = 0;
        for (int j = 0; j < ROWS; j++) present += int'(image.rotation[j][k] != ABSENT);
        if (present < MIN_DEGREE) return 6;
      end

      // Rule 7
      for (int j = 0; j < ROWS; j++) begin
        present = 0;
        for (int k = 0; k < columns; k++) present += int'(image.rotation[j][k] != ABSENT);
        if (present < MIN_DEGREE) return 7;
      end
      return 0;
    endfunction

    // Lowest enabled profile of a bank that breaks a rule, and its rule; rule 0 when all pass
    static function automatic void bank_verdict(bank_image_t images, output int profile,
                                                output int rule);
      profile = 0;
      rule = 0;
      for (int p = 0; p < PROFILES; p++) begin
        rule = first_failing_rule(images[p]);
        if (rule != 0) begin
          profile = p;
          return;
        end
      end
    endfunction

    static function automatic logic [APB_DATA_W-1:0] image_word(profile_image_t image, int word);
      logic [APB_DATA_W-1:0] value;
      int entry;
      value = '0;
      if (word == CFG_WORD) begin
        value[0] = image.enable;
        value[5:4] = 2'(image.ksel);
        value[14:8] = 7'(image.modulus);
        value[18:16] = 3'(image.offset);
        value[22:20] = 3'(image.soft_shift);
        value[24] = image.gate;
      end else if (word < ROTATION_FIRST_WORD) begin
        for (int b = 0; b < 4; b++) begin
          entry = (word - DELAY_FIRST_WORD) * 4 + b;
          value[b*8+:8] = 8'(image.mother[entry/MAX_COLUMNS][entry%MAX_COLUMNS]);
        end
      end else if (word < UNUSED_WORD) begin
        for (int f = 0; f < ROTATIONS_PER_WORD; f++) begin
          entry = (word - ROTATION_FIRST_WORD) * ROTATIONS_PER_WORD + f;
          value[f*5+:5] = 5'(image.rotation[entry/MAX_COLUMNS][entry%MAX_COLUMNS]);
        end
      end else begin
        value = 32'hDEAD_0000 | APB_DATA_W'(word);
      end
      return value;
    endfunction

    static task automatic write_bank(int bank, bank_image_t images);
      for (int p = 0; p < PROFILES; p++) begin
        for (int w = 0; w < PROFILE_WORDS; w++) write_table(bank, p, w, image_word(images[p], w));
      end
    endtask

    // Writes only the words that differ from what the bank holds
    static task automatic update_bank(int bank, bank_image_t images);
      logic [APB_DATA_W-1:0] value;
      for (int p = 0; p < PROFILES; p++) begin
        for (int w = 0; w < PROFILE_WORDS; w++) begin
          value = image_word(images[p], w);
          if (shadow[bank][p][w] !== value) write_table(bank, p, w, value);
        end
      end
    endtask

    // Table lookups, answered one cycle after the request
    static task automatic lookup(input bit encoder, input int bank, input int profile,
                                 output logic enabled, output profile_t compiled);
      @(negedge clk);
      if (encoder) begin
        check(!enc_table.response_valid, "encoder response without a request");
        enc_table.request = 1'b1;
        enc_table.bank = BANK_W'(bank);
        enc_table.profile = PROFILE_W'(profile);
      end else begin
        check(!dec_table.response_valid, "decoder response without a request");
        dec_table.request = 1'b1;
        dec_table.bank = BANK_W'(bank);
        dec_table.profile = PROFILE_W'(profile);
      end
      @(negedge clk);
      enc_table.request = 1'b0;
      dec_table.request = 1'b0;
      if (encoder) begin
        check(enc_table.response_valid, "encoder response missing");
        enabled  = enc_table.enabled;
        compiled = enc_table.compiled;
      end else begin
        check(dec_table.response_valid, "decoder response missing");
        enabled  = dec_table.enabled;
        compiled = dec_table.compiled;
      end
    endtask

    static task automatic expect_lookup(bit encoder, int bank, int profile, profile_image_t image,
                                        bit expect_enabled);
      logic enabled;
      profile_t compiled;
      string where;
      int reduced;
      where = $sformatf("%s lookup bank %0d profile %0d", encoder ? "encoder" : "decoder", bank,
                        profile);
      lookup(encoder, bank, profile, enabled, compiled);
      check(enabled == expect_enabled, $sformatf("%s: enabled %0b", where, enabled));
      if (expect_enabled && enabled) begin
        check(int'(compiled.ksel) == image.ksel, $sformatf("%s: ksel %0d", where, compiled.ksel));
        check(int'(compiled.modulus) == image.modulus, $sformatf(
              "%s: modulus %0d", where, compiled.modulus));
        check(int'(compiled.offset) == image.offset, $sformatf(
              "%s: offset %0d", where, compiled.offset));
        check(int'(compiled.soft_shift) == image.soft_shift, $sformatf(
              "%s: soft shift %0d", where, compiled.soft_shift));
        check(compiled.gate == image.gate, $sformatf("%s: gate %0b", where, compiled.gate));
        for (int j = 0; j < ROWS; j++) begin
          for (int k = 0; k < columns_of_ksel(image.ksel); k++) begin
            reduced = image.mother[j][k] % image.modulus;
            check(int'(compiled.delay[j][k]) == reduced, $sformatf(
                  "%s: delay (%0d, %0d) %0d", where, j, k, compiled.delay[j][k]));
            check(int'(compiled.rotation[j][k]) == image.rotation[j][k], $sformatf(
                  "%s: rotation (%0d, %0d) %0d", where, j, k, compiled.rotation[j][k]));
          end
        end
      end
    endtask

    // Commit of the inactive bank, timed from the COMMIT write until pending clears
    static task automatic commit();
      int unsigned start;
      int unsigned cycles;
      write_word(ADDR_CTRL, CTRL_COMMIT);
      start = cycle;
      @(negedge clk);
      while (dut.u_commit.pending) @(negedge clk);
      cycles = cycle - start;
      last_commit_cycles = cycles;
      check(cycles <= COMMIT_LIMIT, $sformatf("commit took %0d cycles", cycles));
    endtask

    static task automatic expect_commit(int profile, int rule, int active);
      logic [APB_DATA_W-1:0] expected;
      commit();
      expected = APB_DATA_W'(active);
      if (rule != 0) expected |= status_error(profile, rule);
      expect_word(ADDR_STATUS, expected);
      expect_word(ADDR_IRQ_STATUS,
                  APB_DATA_W'(1 << (rule != 0 ? IRQ_COMMIT_FAIL : IRQ_COMMIT_DONE)));
      @(negedge clk);
      check(irq[FULL] == (rule != 0), $sformatf("irq %0b after commit", irq[FULL]));
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);
      expect_word(ADDR_IRQ_STATUS, '0);
    endtask

    // Commit of a bank whose verdict the test states, once the rules agree with it
    static task automatic expect_verdict(int bank, bank_image_t images, int profile, int rule);
      int model_profile;
      int model_rule;
      bank_verdict(images, model_profile, model_rule);
      check(model_profile == profile && model_rule == rule, $sformatf(
            "test bank breaks rule %0d in profile %0d, not rule %0d in profile %0d",
            model_rule,
            model_profile,
            rule,
            profile
            ));
      update_bank(bank, images);
      expect_commit(profile, rule, rule == 0 ? bank : 1 - bank);
    endtask

    // Events
    static task automatic pulse(event_t dec_event, event_t enc_event, int ones, int zeros);
      @(negedge clk);
      dec_events.events = dec_event;
      enc_events.events = enc_event;
      corrected_events.corrected_ones = COUNT_W'(ones);
      corrected_events.corrected_zeros = COUNT_W'(zeros);
      minimal_dec_events.events = dec_event;
      minimal_enc_events.events = enc_event;
      @(negedge clk);
      dec_events.events = '0;
      enc_events.events = '0;
      corrected_events.corrected_ones = '0;
      corrected_events.corrected_zeros = '0;
      minimal_dec_events.events = '0;
      minimal_enc_events.events = '0;
    endtask

    static function automatic logic [APB_DATA_W-1:0] saturate(logic [APB_DATA_W-1:0] count,
                                                              int add);
      longint sum;
      sum = longint'(count) + longint'(add);
      return sum > longint'(COUNTER_MAX) ? COUNTER_MAX : APB_DATA_W'(sum);
    endfunction

    static task automatic count_events(event_t dec_event, event_t enc_event, int ones, int zeros);
      logic [CORRECTED_ONES-1:0] fired;
      pulse(dec_event, enc_event, ones, zeros);
      fired = {
        enc_event.enc_tlast_missing,
        enc_event.enc_tlast_early,
        enc_event.enc_desc_invalid,
        enc_event.enc_frame,
        dec_event.dec_tlast_missing,
        dec_event.dec_tlast_early,
        dec_event.dec_desc_invalid,
        dec_event.dec_uncorrectable,
        dec_event.dec_frame
      };
      for (int c = 0; c < CORRECTED_ONES; c++) begin
        expected_count[c] = saturate(expected_count[c], int'(fired[c]));
      end
      expected_count[CORRECTED_ONES] = saturate(expected_count[CORRECTED_ONES], ones);
      expected_count[CORRECTED_ZEROS] = saturate(expected_count[CORRECTED_ZEROS], zeros);
      expected_count[STAGES_SKIPPED] =
          saturate(expected_count[STAGES_SKIPPED], int'(dec_event.dec_skipped));
    endtask

    static task automatic expect_counters();
      for (int c = 0; c < COUNTERS; c++) expect_word(counter_address(c), expected_count[c]);
    endtask

    static function automatic event_t one_event(int index);
      event_t value;
      value = '0;
      value[$bits(event_t)-1-index] = 1'b1;
      return value;
    endfunction

    // Tests
    static task automatic test_reset_values();
      expect_word(ADDR_ID, ID_VALUE);
      expect_word(ADDR_BUILD, BUILD_ALL_OPTIONS);
      expect_word(ADDR_CTRL, '0);
      expect_word(ADDR_STATUS, '0);
      expect_word(ADDR_IRQ_STATUS, '0);
      expect_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
      for (int c = 0; c < COUNTERS; c++) expect_word(counter_address(c), '0);
      expect_word(ADDR_ID, ID_VALUE, 0, MINIMAL);
      expect_word(ADDR_BUILD, BUILD_NO_OPTIONS, 0, MINIMAL);
      expect_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET_NO_ECC, 0, MINIMAL);
      check(dec_bank.active == 0 && enc_bank.active == 0, "bank 0 not active after reset");
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int p = 0; p < PROFILES; p++) begin
          expect_lookup(p % 2 == 1, bank, p, disabled_profile(p), 0);
        end
      end
    endtask

    static task automatic test_register_access();
      logic [APB_DATA_W-1:0] kept;
      // Unmapped addresses read zero with an error and take no write
      expect_word(12'h018, '0, 1);
      expect_word(12'h01C, '0, 1);
      expect_word(12'h050, '0, 1);
      expect_word(12'h100, '0, 1);
      expect_word(12'h7FC, '0, 1);
      write_word(12'h018, '1, 4'hF, 1);
      write_word(12'h7FC, '1, 4'hF, 1);
      // Counters are unmapped without statistics
      for (int c = 0; c < COUNTERS; c++) expect_word(counter_address(c), '0, 1, MINIMAL);
      write_word(counter_address(0), '1, 4'hF, 1, MINIMAL);
      // Read-only registers ignore writes without an error
      write_word(ADDR_ID, 32'h1234_5678);
      expect_word(ADDR_ID, ID_VALUE);
      write_word(ADDR_BUILD, '0);
      expect_word(ADDR_BUILD, BUILD_ALL_OPTIONS);
      write_word(ADDR_STATUS, '1);
      expect_word(ADDR_STATUS, '0);
      write_word(counter_address(0), '1);
      expect_word(counter_address(0), '0);
      // Byte strobes
      write_word(ADDR_IRQ_ENABLE, '1, 4'b0001);
      expect_word(ADDR_IRQ_ENABLE, 32'hDFF);
      write_word(ADDR_IRQ_ENABLE, '0, 4'b0010);
      expect_word(ADDR_IRQ_ENABLE, 32'h0FF);
      write_word(ADDR_IRQ_ENABLE, '0, 4'b1100);
      expect_word(ADDR_IRQ_ENABLE, 32'h0FF);
      write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
      expect_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
      write_word(ADDR_CTRL, CTRL_COMMIT | CTRL_CLEAR_COUNTERS, 4'b1110);
      expect_word(ADDR_STATUS, '0);
      // Table words with strobes in the inactive bank
      write_table(1, 3, 5, 32'h1122_3344);
      write_table(1, 3, 5, 32'hAABB_CCDD, 4'b0101);
      expect_word(table_address(1, 3, 5), 32'h11BB_33DD);
      write_table(1, 7, 31, 32'h0A0B_0C0D);
      write_table(1, 7, 31, 32'h0102_0304, 4'b1000);
      write_table(1, 7, 31, 32'hF0E0_D0C0, 4'b0110);
      expect_word(table_address(1, 7, 31), 32'h01E0_D00D);
      write_table(1, 0, 0, 32'h0BAD_BEEF);
      write_table(1, 0, 0, 32'hCAFE_F00D, 4'b0000);
      expect_word(table_address(1, 0, 0), shadow[1][0][0]);
      // The active bank refuses writes and keeps its word
      read_word(table_address(0, 2, 9), kept);
      write_word(table_address(0, 2, 9), ~kept, 4'hF, 1);
      expect_word(table_address(0, 2, 9), kept);
    endtask

    static task automatic test_first_commit(output bank_image_t images);
      images[0] = legal_profile(3, 29, 2, 0);
      images[1] = legal_profile(0, 31, 5, 1);
      images[2] = legal_profile(1, 27, 7, 2);
      images[3] = disabled_profile(3);
      images[4] = legal_profile(3, MAX_MEMORY + 1, 1, 4);
      images[5] = legal_profile(supported(2) ? 2 : 3, 30, 3, 5);
      images[6] = legal_profile(3, 27, 0, 6);
      images[7] = legal_profile(1, MAX_MEMORY + 1, 6, 7);
      write_bank(1, images);
      commit();
      $display("tb_regs: commit of one bank took %0d cycles", last_commit_cycles);
      expect_word(ADDR_STATUS, STATUS_ACTIVE_BANK);
      expect_word(ADDR_IRQ_STATUS, APB_DATA_W'(1 << IRQ_COMMIT_DONE));
      check(!irq[FULL], "irq from COMMIT_DONE, which is disabled at reset");
      check(dec_bank.active == 1 && enc_bank.active == 1, "bank 1 not active");
      for (int p = 0; p < PROFILES; p++) begin
        expect_lookup(0, 1, p, images[p], images[p].enable);
        expect_lookup(1, 1, p, images[p], images[p].enable);
      end
      // The bank just committed is active now and refuses writes
      write_word(table_address(1, 0, 1), '0, 4'hF, 1);
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);
    endtask

    static task automatic test_rules();
      bank_image_t base;
      bank_image_t images;
      int parity;
      for (int p = 0; p < PROFILES; p++) base[p] = legal_profile(3, 29, p % 8, p);

      // Rule 1: modulus, rotation and K
      images = base;
      images[0].modulus = 1;
      write_bank(0, images);
      expect_commit(0, 1, 1);

      images = base;
      images[2].modulus = MAX_MEMORY + 2;
      write_bank(0, images);
      expect_commit(2, 1, 1);

      images = base;
      images[1].modulus = 0;
      write_bank(0, images);
      expect_commit(1, 1, 1);

      images = base;
      images[3].rotation[1][5] = delta_of_ksel(3);
      write_bank(0, images);
      expect_commit(3, 1, 1);

      // Rule 1: soft-output shift just past its limit and at the top of its field
      images = base;
      images[5].soft_shift = MAX_SOFT_SHIFT + 1;
      write_bank(0, images);
      expect_commit(5, 1, 1);

      images = base;
      images[7].soft_shift = 7;
      write_bank(0, images);
      expect_commit(7, 1, 1);

      if (!supported(2)) begin
        images = base;
        images[0] = legal_profile(2, 29, 0, 0);
        write_bank(0, images);
        expect_commit(0, 1, 1);
      end

      // Rule 2: parity column 0 with its zero delay in row 1
      images = base;
      parity = parity_of(3, 0);
      images[4].mother[0][parity] = FIRST_DELAY;
      images[4].mother[1][parity] = 0;
      images[4].mother[2][parity] = SECOND_DELAY;
      write_bank(0, images);
      expect_commit(4, 2, 1);

      // Rule 2: parity column 1 with a second zero delay, and in the full build parity column 2
      // with no zero at all
      images = base;
      parity = parity_of(3, 1);
      images[2].mother[0][parity] = 29;
      images[2].mother[1][parity] = 0;
      images[2].mother[2][parity] = SECOND_DELAY;
      write_bank(0, images);
      expect_commit(2, 2, 1);

      if (MAX_MEMORY + 1 > THIRD_DELAY) begin
        images = base;
        images[6] = legal_profile(3, MAX_MEMORY + 1, 6, 6);
        parity = parity_of(3, 2);
        for (int j = 0; j < ROWS; j++) begin
          images[6].mother[j][parity] = FIRST_DELAY * (j + 1);
        end
        write_bank(0, images);
        expect_commit(6, 2, 1);
      end

      // Rule 3 at its limits: a delay of 11, and two delays 11 apart
      images = base;
      images[0].mother[0][INFO_COLUMN] = 0;
      images[0].mother[1][INFO_COLUMN] = 11;
      images[0].mother[2][INFO_COLUMN] = SECOND_DELAY;
      write_bank(0, images);
      expect_commit(0, 3, 1);

      images = base;
      images[1].mother[0][INFO_COLUMN] = 14;
      images[1].mother[1][INFO_COLUMN] = 0;
      images[1].mother[2][INFO_COLUMN] = 25;
      write_bank(0, images);
      expect_commit(1, 3, 1);

      // Rule 3: nonzero delays 9 apart, and one below 12
      images = base;
      images[5].mother[0][INFO_COLUMN] = 0;
      images[5].mother[1][INFO_COLUMN] = FIRST_DELAY;
      images[5].mother[2][INFO_COLUMN] = 22;
      write_bank(0, images);
      expect_commit(5, 3, 1);

      images = base;
      images[6].mother[0][INFO_COLUMN] = 5 + 29;
      images[6].mother[1][INFO_COLUMN] = 0;
      images[6].mother[2][INFO_COLUMN] = 18;
      write_bank(0, images);
      expect_commit(6, 3, 1);

      // Rule 4: a shared class, and a nonzero delay in class 0
      images = base;
      images[7].mother[0][INFO_COLUMN] = 0;
      images[7].mother[1][INFO_COLUMN] = 14;
      images[7].mother[2][INFO_COLUMN] = SECOND_DELAY;
      write_bank(0, images);
      expect_commit(7, 4, 1);

      images = base;
      images[2].mother[0][INFO_COLUMN] = 12;
      images[2].mother[1][INFO_COLUMN] = 0;
      images[2].mother[2][INFO_COLUMN] = 25 + 2 * 29;
      write_bank(0, images);
      expect_commit(2, 4, 1);

      if (MAX_MEMORY + 1 > THIRD_DELAY) begin
        images = base;
        images[5] = legal_profile(3, MAX_MEMORY + 1, 5, 5);
        images[5].mother[0][INFO_COLUMN] = 12;
        images[5].mother[1][INFO_COLUMN] = 25;
        images[5].mother[2][INFO_COLUMN] = 38;
        write_bank(0, images);
        expect_commit(5, 4, 1);
      end

      // Rules 3 and 4 together report 3
      images = base;
      images[3].mother[0][INFO_COLUMN] = 0;
      images[3].mother[1][INFO_COLUMN] = FIRST_DELAY;
      images[3].mother[2][INFO_COLUMN] = 17;
      write_bank(0, images);
      expect_commit(3, 3, 1);

      // A mother delay of M reduces to 0 and then shares class 0
      images = base;
      images[1].mother[0][INFO_COLUMN] = 0;
      images[1].mother[1][INFO_COLUMN] = FIRST_DELAY;
      images[1].mother[2][INFO_COLUMN] = 29;
      write_bank(0, images);
      expect_commit(1, 4, 1);

      // The lowest failing enabled profile is reported; disabled ones are not checked
      images = base;
      images[0] = disabled_profile(0);
      images[1].mother[0][INFO_COLUMN] = 0;
      images[1].mother[1][INFO_COLUMN] = 14;
      images[1].mother[2][INFO_COLUMN] = SECOND_DELAY;
      images[4].modulus = 1;
      write_bank(0, images);
      expect_commit(1, 4, 1);

      // Then a good bank 0 commits
      images = base;
      images[0] = disabled_profile(0);
      write_bank(0, images);
      expect_commit(0, 0, 0);
      for (int p = 0; p < PROFILES; p++)
        expect_lookup(p % 2 == 0, 0, p, images[p], images[p].enable);
    endtask

    static task automatic test_in_use(bank_image_t bank1_images);
      logic [APB_DATA_W-1:0] status;
      int unsigned cycles;
      // Bank 0 is active, bank 1 inactive and held by an encoder descriptor
      @(negedge clk);
      enc_bank.in_use = 2'b10;
      expect_word(ADDR_STATUS, STATUS_INACTIVE_LOCKED);
      write_word(table_address(1, 0, 1), '0, 4'hF, 1);
      write_word(ADDR_CTRL, CTRL_COMMIT);
      repeat (600) @(posedge clk);
      expect_word(ADDR_STATUS, STATUS_PENDING | STATUS_INACTIVE_LOCKED);
      expect_word(ADDR_CTRL, CTRL_COMMIT);
      write_word(ADDR_CTRL, CTRL_COMMIT);
      // The decoder takes the stamp over, then lets it go
      @(negedge clk);
      dec_bank.in_use = 2'b10;
      enc_bank.in_use = 2'b00;
      repeat (50) @(posedge clk);
      expect_word(ADDR_STATUS, STATUS_PENDING | STATUS_INACTIVE_LOCKED);
      @(negedge clk);
      dec_bank.in_use = 2'b00;
      // Locked by the pending commit alone
      write_word(table_address(1, 0, 1), '0, 4'hF, 1);
      expect_word(ADDR_STATUS, STATUS_PENDING);
      cycles = 0;
      do begin
        read_word(ADDR_STATUS, status);
        cycles++;
      end while (status[1] && cycles < COMMIT_LIMIT);
      check(status == STATUS_ACTIVE_BANK, $sformatf("status 0x%08h after the held commit", status));
      // The second COMMIT write started nothing
      repeat (20) @(posedge clk);
      expect_word(ADDR_STATUS, STATUS_ACTIVE_BANK);
      for (int p = 0; p < PROFILES; p++) begin
        expect_lookup(0, 1, p, bank1_images[p], bank1_images[p].enable);
      end
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);

      // The old bank stays locked while a descriptor still carries its stamp
      @(negedge clk);
      dec_bank.in_use = 2'b01;
      expect_word(ADDR_STATUS, STATUS_ACTIVE_BANK | STATUS_INACTIVE_LOCKED);
      write_word(table_address(0, 0, 1), '0, 4'hF, 1);
      @(negedge clk);
      dec_bank.in_use = 2'b00;
      expect_word(ADDR_STATUS, STATUS_ACTIVE_BANK);
      write_table(0, 0, 1, 32'h5555_AAAA);
      expect_word(table_address(0, 0, 1), 32'h5555_AAAA);
    endtask

    static task automatic test_commit_under_reads();
      bank_image_t images;
      bank_image_t active_images;
      logic [APB_DATA_W-1:0] value;
      int unsigned start;
      int unsigned cycles;
      int word;
      // Eight enabled K = 24 profiles in bank 0, with the bus idle
      for (int p = 0; p < PROFILES; p++) images[p] = legal_profile(3, MAX_MEMORY + 1, p, p + 3);
      write_bank(0, images);
      commit();
      $display("tb_regs: commit of eight K = 24 profiles took %0d cycles", last_commit_cycles);
      expect_word(ADDR_STATUS, '0);
      for (int p = 0; p < PROFILES; p++) expect_lookup(p % 2 == 1, 0, p, images[p], 1);
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);
      active_images = images;

      // The same in bank 1 while table reads take the RAM from the walk and lookups of the
      // active bank go on
      for (int p = 0; p < PROFILES; p++) images[p] = legal_profile(3, 29, p, p + 5);
      write_bank(1, images);
      write_word(ADDR_CTRL, CTRL_COMMIT);
      start = cycle;
      for (int i = 0; i < 120; i++) begin
        word = (i * 37) % (PROFILES * PROFILE_WORDS);
        read_word(table_address(1, word / PROFILE_WORDS, word % PROFILE_WORDS), value);
        check(value == shadow[1][word/PROFILE_WORDS][word%PROFILE_WORDS], $sformatf(
              "table read during commit: 0x%08h", value));
        if (i % 10 == 0) expect_lookup(i % 20 == 0, 0, i % PROFILES, active_images[i%PROFILES], 1);
      end
      while (dut.u_commit.pending) @(negedge clk);
      cycles = cycle - start;
      $display("tb_regs: commit under table reads took %0d cycles", cycles);
      check(cycles <= COMMIT_LIMIT, "commit under reads too slow");
      expect_word(ADDR_STATUS, STATUS_ACTIVE_BANK);
      for (int p = 0; p < PROFILES; p++) expect_lookup(p % 2 == 0, 1, p, images[p], 1);
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);
    endtask

    // Bank 1 is active, so the refused commits write bank 0
    static task automatic test_irregular_rules();
      bank_image_t base;
      bank_image_t images;
      int ksel;
      int column;
      for (int p = 0; p < PROFILES; p++) base[p] = legal_profile(irregular_ksel(p), 29, p, p);

      // Rule 1 still bounds a present entry's rotation from delta up to 30 at every K, next to an
      // absent entry of the same row
      for (int p = 0; p < PROFILES; p++) begin
        images = base;
        ksel = irregular_ksel(p);
        column = (5 * p + 1) % columns_of_ksel(ksel);
        images[p].rotation[p%ROWS][column] = p < 4 ? delta_of_ksel(ksel) : ABSENT - 1;
        images[p].rotation[p%ROWS][(column+1)%columns_of_ksel(ksel)] = ABSENT;
        expect_verdict(0, images, p, RULE_SUPPORTED);
      end

      // Rule 5: each parity entry left out in turn
      for (int i = 0; i < ROWS; i++) begin
        images = base;
        images[2*i+1].rotation[i][parity_of(images[2*i+1].ksel, i)] = ABSENT;
        expect_verdict(0, images, 2 * i + 1, RULE_PARITY_PRESENT);
      end

      // Rule 6: an information column with one entry, a parity column with only its own, and a
      // column with none
      images = base;
      images[0].rotation[0][INFO_COLUMN] = ABSENT;
      images[0].rotation[1][INFO_COLUMN] = ABSENT;
      expect_verdict(0, images, 0, RULE_COLUMN_DEGREE);

      images = base;
      images[3].rotation[0][parity_of(images[3].ksel, 2)] = ABSENT;
      images[3].rotation[1][parity_of(images[3].ksel, 2)] = ABSENT;
      expect_verdict(0, images, 3, RULE_COLUMN_DEGREE);

      images = base;
      for (int j = 0; j < ROWS; j++) images[6].rotation[j][0] = ABSENT;
      expect_verdict(0, images, 6, RULE_COLUMN_DEGREE);

      // Rule 7: a check row left with its parity column alone, at K = 6 and K = 24
      images = base;
      images[4] = sparse_row_profile(0, 4, 4, 1);
      images[4].rotation[1][0] = ABSENT;
      expect_verdict(0, images, 4, RULE_ROW_DEGREE);

      images = base;
      images[7] = sparse_row_profile(3, 7, 7, 2);
      images[7].rotation[2][0] = ABSENT;
      expect_verdict(0, images, 7, RULE_ROW_DEGREE);

      // Rules 2 to 4 still apply to the delays of absent entries
      images = base;
      column = parity_of(images[4].ksel, 1);
      images[4].rotation[0][column] = ABSENT;
      images[4].mother[0][column] = 0;
      expect_verdict(0, images, 4, 2);

      images = base;
      images[6].mother[0][INFO_COLUMN] = 0;
      images[6].mother[1][INFO_COLUMN] = 22;
      images[6].mother[2][INFO_COLUMN] = FIRST_DELAY;
      images[6].rotation[1][INFO_COLUMN] = ABSENT;
      expect_verdict(0, images, 6, 3);

      // Rules 4 and 6 together report 4, rules 5 and 7 together report 5
      images = base;
      images[2].mother[0][INFO_COLUMN] = 0;
      images[2].mother[1][INFO_COLUMN] = 14;
      images[2].mother[2][INFO_COLUMN] = SECOND_DELAY;
      images[2].rotation[0][INFO_COLUMN] = ABSENT;
      images[2].rotation[2][INFO_COLUMN] = ABSENT;
      expect_verdict(0, images, 2, RULE_BANKING);

      images = base;
      images[5] = sparse_row_profile(irregular_ksel(5), 5, 5, 0);
      images[5].rotation[0][parity_of(images[5].ksel, 0)] = ABSENT;
      expect_verdict(0, images, 5, RULE_PARITY_PRESENT);

      // A disabled profile is not checked, and the lowest failing profile is reported
      images = base;
      images[1] = sparse_row_profile(irregular_ksel(1), 1, 1, 2);
      images[1].rotation[2][parity_of(images[1].ksel, 2)] = ABSENT;
      images[1].rotation[0][0] = ABSENT;
      images[1].enable = 0;
      images[3] = sparse_row_profile(irregular_ksel(3), 3, 3, 1);
      images[3].rotation[1][0] = ABSENT;
      images[6].rotation[0][parity_of(images[6].ksel, 0)] = ABSENT;
      expect_verdict(0, images, 3, RULE_ROW_DEGREE);

      // Then a bank of irregular profiles commits: rows of degree two, parity columns of degree
      // two, and entries past K marked absent as well
      for (int p = 0; p < PROFILES; p++) begin
        images[p] = p % 2 == 0 ? sparse_row_profile(irregular_ksel(p), p, p, p / 2 % ROWS) :
            irregular_profile(irregular_ksel(p), p, p);
      end
      images[6].enable = 0;
      images[6].rotation[0][parity_of(images[6].ksel, 0)] = ABSENT;
      expect_verdict(0, images, 0, 0);
      for (int p = 0; p < PROFILES; p++) begin
        expect_lookup(p % 2 == 0, 0, p, images[p], images[p].enable);
        expect_lookup(p % 2 == 1, 0, p, images[p], images[p].enable);
      end
    endtask

    // Random profiles judged by the rules above: regular ones, ones with scattered absent entries,
    // ones with a sparse check row, the odd rotation out of range, and disabled ones
    static task automatic test_random_degrees();
      bank_image_t images;
      logic [APB_DATA_W-1:0] status;
      int bank;
      int ksel;
      int columns;
      int shape;
      int row;
      int parity;
      int column;
      int profile;
      int rule;
      int verdicts[RULE_ROW_DEGREE+1];
      string summary;
      read_word(ADDR_STATUS, status);
      bank = status[0] ? 0 : 1;
      for (int n = 0; n < RANDOM_COMMITS; n++) begin
        for (int p = 0; p < PROFILES; p++) begin
          ksel = irregular_ksel($urandom_range(PROFILES - 1));
          columns = columns_of_ksel(ksel);
          images[p] = legal_profile(ksel, 29, $urandom_range(7), $urandom_range(5));
          shape = $urandom_range(7);

          // Scattered absent entries
          if (shape < 2) begin
            for (int j = 0; j < ROWS; j++) begin
              for (int k = 0; k < columns; k++) begin
                if ($urandom_range(15) == 0) images[p].rotation[j][k] = ABSENT;
              end
            end
          end

          // A check row with one to three columns, sometimes without its parity entry
          if (shape == 2 || shape == 3) begin
            row = $urandom_range(ROWS - 1);
            parity = parity_of(ksel, row);
            column = parity == 1 ? 2 : 1;
            images[p] = sparse_row_profile(ksel, images[p].offset, $urandom_range(5), row);
            if ($urandom_range(2) == 0) images[p].rotation[row][0] = ABSENT;
            if ($urandom_range(2) == 0) images[p].rotation[row][column] = 0;
            if ($urandom_range(3) == 0) images[p].rotation[row][parity] = ABSENT;
          end

          if ($urandom_range(39) == 0) begin
            row = $urandom_range(ROWS - 1);
            column = $urandom_range(columns - 1);
            images[p].rotation[row][column] = $urandom_range(ABSENT - 1, delta_of_ksel(ksel));
          end
          if ($urandom_range(2) == 0) images[p].enable = 0;
        end
        bank_verdict(images, profile, rule);
        verdicts[rule]++;
        update_bank(bank, images);
        expect_commit(profile, rule, rule == 0 ? bank : 1 - bank);
        if (rule == 0) bank = 1 - bank;
      end
      summary = $sformatf("%0d committed", verdicts[0]);
      for (int r = 1; r <= RULE_ROW_DEGREE; r++) begin
        summary = {summary, $sformatf(", %0d refused by rule %0d", verdicts[r], r)};
      end
      $display("tb_regs: random commits: %s", summary);
    endtask

    static function automatic int banks_of(int memory);
      case (memory)
        MEMORY_WINDOW: return WINDOW_BANKS;
        MEMORY_RECORD: return RECORD_BANKS;
        MEMORY_CONTROL: return 1;
        default: return 0;
      endcase
    endfunction

    static function automatic logic [APB_DATA_W-1:0] inject_value(
        bit arm, bit double_flip, int memory, int stage, int bank, int first_bit, int second_bit);
      logic [APB_DATA_W-1:0] value;
      value = '0;
      value[0] = arm;
      value[1] = double_flip;
      value[3:2] = 2'(memory);
      value[7:4] = 4'(stage);
      value[15:8] = 8'(bank);
      value[21:16] = 6'(first_bit);
      value[29:24] = 6'(second_bit);
      return value;
    endfunction

    static function automatic ecc_inject_t inject_fields(logic [APB_DATA_W-1:0] value);
      ecc_inject_t fields;
      fields.stage = value[7:4];
      fields.memory = ecc_memory_e'(value[3:2]);
      fields.bank = value[15:8];
      fields.first_bit = value[21:16];
      fields.second_bit = value[29:24];
      fields.double_flip = value[1];
      return fields;
    endfunction

    static function automatic logic [APB_DATA_W-1:0] capture_value(int stage,
                                                                   ecc_event_t stage_event);
      logic [APB_DATA_W-1:0] value;
      value = '0;
      value[0] = 1'b1;
      value[2:1] = stage_event.memory;
      value[7:4] = 4'(stage);
      value[15:8] = stage_event.bank;
      value[16+:ECC_ADDRESS_W] = stage_event.address;
      return value;
    endfunction

    static function automatic ecc_event_t random_event(bit corrected, bit uncorrectable, bit fatal);
      ecc_event_t value;
      int memory;
      memory = fatal ? MEMORY_CONTROL : $urandom_range(ECC_MEMORIES - 1, 0);
      value.corrected = corrected;
      value.uncorrectable = uncorrectable;
      value.fatal = fatal;
      value.memory = ecc_memory_e'(memory);
      value.bank = ECC_BANK_W'($urandom_range(banks_of(memory) - 1, 0));
      value.address = ECC_ADDRESS_W'($urandom_range(WINDOW - 1, 0));
      return value;
    endfunction

    // A corrected and an uncorrectable word in every stage, none fatal
    static function automatic ecc_event_t [STAGES-1:0] every_stage();
      ecc_event_t [STAGES-1:0] events;
      for (int s = 0; s < STAGES; s++) events[s] = random_event(1, 1, 0);
      return events;
    endfunction

    // Stage events in one cycle, on both units
    static task automatic ecc_pulse(ecc_event_t [STAGES-1:0] events);
      @(negedge clk);
      ecc.events = events;
      minimal_ecc.events = events;
      @(negedge clk);
      ecc.events = '0;
      minimal_ecc.events = '0;
    endtask

    static task automatic count_ecc(ecc_event_t [STAGES-1:0] events);
      int corrected;
      int uncorrectable;
      corrected = 0;
      uncorrectable = 0;
      for (int s = 0; s < STAGES; s++) begin
        corrected += int'(events[s].corrected);
        uncorrectable += int'(events[s].uncorrectable);
      end
      ecc_pulse(events);
      expected_ecc_corrected = saturate(expected_ecc_corrected, corrected);
      expected_ecc_uncorrect = saturate(expected_ecc_uncorrect, uncorrectable);
    endtask

    static task automatic expect_ecc_counters();
      expect_word(ADDR_ECC_CORRECTED, expected_ecc_corrected);
      expect_word(ADDR_ECC_UNCORRECT, expected_ecc_uncorrect);
    endtask

    static task automatic expect_inject(logic [APB_DATA_W-1:0] value, bit expect_error,
                                        logic [APB_DATA_W-1:0] kept, string what);
      int unsigned pulses;
      pulses = arm_pulses;
      write_word(ADDR_ECC_INJECT, value, 4'hF, expect_error);
      expect_word(ADDR_ECC_INJECT, kept);
      check(arm_pulses == pulses + (!expect_error && value[0] ? 1 : 0), $sformatf(
            "%s: %0d arm pulses", what, arm_pulses - pulses));
    endtask

    static task automatic apply_injection();
      @(negedge clk);
      ecc.inject_applied = 1'b1;
      @(negedge clk);
      ecc.inject_applied = 1'b0;
    endtask

    static task automatic test_ecc_capture();
      ecc_event_t [STAGES-1:0] events;
      ecc_event_t [STAGES-1:0] earlier;
      ecc_event_t [STAGES-1:0] during;
      logic [APB_DATA_W-1:0] kept;
      logic [APB_DATA_W-1:0] status;

      // Lowest stage first, corrected-only stages below it do not count
      write_word(ADDR_CTRL, CTRL_CLEAR_ECC_CAPTURE);
      expect_word(ADDR_ECC_CAPTURE, '0);
      expect_word(ADDR_CTRL, '0);
      events = '0;
      events[2] = random_event(1, 0, 0);
      events[4] = random_event(1, 1, 0);
      events[9] = random_event(0, 1, 0);
      events[11] = random_event(0, 1, 0);
      count_ecc(events);
      kept = capture_value(4, events[4]);
      expect_word(ADDR_ECC_CAPTURE, kept);

      // Held through later events, also of lower stages
      events = '0;
      events[0] = random_event(0, 1, 0);
      count_ecc(events);
      expect_word(ADDR_ECC_CAPTURE, kept);

      // Cleared with one event in the cycle before the clear and one in its cycle: only the second
      earlier = '0;
      earlier[1] = random_event(0, 1, 0);
      during = '0;
      during[6] = random_event(0, 1, 0);
      during[7] = random_event(0, 1, 0);
      fork
        write_word(ADDR_CTRL, CTRL_CLEAR_ECC_CAPTURE);
        begin
          @(negedge clk);
          ecc.events = earlier;
          @(negedge clk);
          ecc.events = during;
          @(negedge clk);
          ecc.events = '0;
        end
      join
      expected_ecc_uncorrect = saturate(expected_ecc_uncorrect, 3);
      expect_word(ADDR_ECC_CAPTURE, capture_value(6, during[6]));

      // Each memory at its highest bank and address, in every stage
      for (int memory = 0; memory < ECC_MEMORIES; memory++) begin
        for (int s = 0; s < STAGES; s++) begin
          write_word(ADDR_CTRL, CTRL_CLEAR_ECC_CAPTURE);
          events = '0;
          events[s] = random_event(0, 1, 0);
          events[s].memory = ecc_memory_e'(memory);
          events[s].bank = ECC_BANK_W'(banks_of(memory) - 1 - (s % 2));
          events[s].address = ECC_ADDRESS_W'(s % 2 == 0 ? WINDOW - 1 : s);
          if (banks_of(memory) == 1) events[s].bank = '0;
          count_ecc(events);
          expect_word(ADDR_ECC_CAPTURE, capture_value(s, events[s]));
        end
      end

      // Fatal: sticky in STATUS until reset, raised as its own source
      read_word(ADDR_STATUS, status);
      check(!status[STATUS_ECC_FATAL], "ECC_FATAL before a fatal event");
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);
      write_word(ADDR_CTRL, CTRL_CLEAR_ECC_CAPTURE);
      events = '0;
      events[10] = random_event(0, 1, 1);
      events[3] = random_event(1, 0, 0);
      count_ecc(events);
      read_word(ADDR_STATUS, status);
      check(status[STATUS_ECC_FATAL], "ECC_FATAL not set");
      expect_word(ADDR_ECC_CAPTURE, capture_value(10, events[10]));
      expect_word(
          ADDR_IRQ_STATUS,
          APB_DATA_W'(1 << IRQ_ECC_CORRECTED | 1 << IRQ_ECC_UNCORRECTABLE | 1 << IRQ_ECC_FATAL));
      write_word(ADDR_IRQ_ENABLE, APB_DATA_W'(1 << IRQ_ECC_FATAL));
      @(negedge clk);
      check(irq[FULL], "irq low with ECC_FATAL enabled");
      write_word(ADDR_IRQ_STATUS, APB_DATA_W'(1 << IRQ_ECC_FATAL));
      @(negedge clk);
      check(!irq[FULL], "irq after ECC_FATAL cleared");
      write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
      write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS | CTRL_CLEAR_ECC_CAPTURE);
      write_word(ADDR_STATUS, '1);
      repeat (10) @(negedge clk);
      read_word(ADDR_STATUS, status);
      check(status[STATUS_ECC_FATAL], "ECC_FATAL cleared without reset");
      expected_ecc_corrected = '0;
      expected_ecc_uncorrect = '0;
      for (int c = 0; c < COUNTERS; c++) expected_count[c] = '0;
      expect_ecc_counters();
      expect_word(ADDR_ECC_CAPTURE, '0);
      write_word(ADDR_IRQ_STATUS, IRQ_ALL);

      // Without ECC: no fatal status, no capture, and the clear bit is accepted
      read_word(ADDR_STATUS, status, 0, MINIMAL);
      check(!status[STATUS_ECC_FATAL], "ECC_FATAL without ECC");
      write_word(ADDR_CTRL, CTRL_CLEAR_ECC_CAPTURE, 4'hF, 0, MINIMAL);
      expect_word(ADDR_ECC_CAPTURE, '0, 0, MINIMAL);
      read_word(ADDR_IRQ_STATUS, status, 0, MINIMAL);
      check(status[IRQ_ECC_FATAL:IRQ_ECC_CORRECTED] == '0, "ECC interrupt without ECC");
      write_word(ADDR_IRQ_STATUS, IRQ_ALL, 4'hF, 0, MINIMAL);
    endtask

    static task automatic test_ecc_inject();
      logic [APB_DATA_W-1:0] value;
      logic [APB_DATA_W-1:0] kept;
      logic [APB_DATA_W-1:0] refused[$];

      // Read-back of every field, reserved bits dropped, and byte strobes
      value = inject_value(0, 1, MEMORY_RECORD, 11, RECORD_BANKS - 1, 63, 42);
      expect_inject(value | 32'hC0C0_0000, 0, value, "fields");
      write_word(ADDR_ECC_INJECT, 32'h0000_0500, 4'b0010);
      value[15:8] = 8'h05;
      expect_word(ADDR_ECC_INJECT, value);
      write_word(ADDR_ECC_INJECT, 32'h2A15_0000, 4'b0100);
      value[21:16] = 6'h15;
      expect_word(ADDR_ECC_INJECT, value);
      write_word(ADDR_ECC_INJECT, 32'h0000_0000, 4'b0000);
      expect_word(ADDR_ECC_INJECT, value);
      check(arm_pulses == 0, "arm pulse from a write without ARM");

      // Refused: STAGE 12 to 15, MEMORY 3, a bank past its memory, also from a strobed byte
      for (int stage = STAGES; stage < 16; stage++) begin
        refused.push_back(inject_value(1, 0, MEMORY_WINDOW, stage, 0, 0, 0));
      end
      refused.push_back(inject_value(1, 0, 3, 0, 0, 0, 0));
      refused.push_back(inject_value(0, 0, 3, 5, 0, 1, 2));
      refused.push_back(inject_value(1, 0, MEMORY_WINDOW, 0, WINDOW_BANKS, 0, 0));
      refused.push_back(inject_value(1, 0, MEMORY_RECORD, 1, RECORD_BANKS, 0, 0));
      refused.push_back(inject_value(1, 0, MEMORY_CONTROL, 2, 1, 0, 0));
      refused.push_back(inject_value(0, 1, MEMORY_CONTROL, 2, 255, 0, 0));
      refused.push_back(inject_value(1, 0, MEMORY_WINDOW, 3, 255, 0, 0));
      foreach (refused[r]) expect_inject(refused[r], 1, value, $sformatf("refusal %0d", r));
      value = inject_value(0, 0, MEMORY_WINDOW, 0, WINDOW_BANKS - 1, 0, 0);
      expect_inject(value, 0, value, "highest window bank");
      write_word(ADDR_ECC_INJECT, APB_DATA_W'(MEMORY_RECORD << 2 | 1), 4'b0001, 1);
      expect_word(ADDR_ECC_INJECT, value);
      expect_inject(inject_value(0, 0, MEMORY_CONTROL, 0, 0, 0, 0), 0, inject_value(
                    0, 0, MEMORY_CONTROL, 0, 0, 0, 0), "control bank");
      check(arm_pulses == 0, "arm pulse from a refused write");

      // The example of the specification: one arm pulse with the fields, ARM held until applied
      value = 32'h0005_0A01;
      expect_inject(value, 0, value, "arming");
      check(arm_fields == inject_fields(value), "arm pulse fields differ from the write");
      repeat (20) @(negedge clk);
      check(ecc.inject == inject_fields(value) && !ecc.inject_arm, "injection not held steady");
      kept = value;
      expect_inject(inject_value(0, 0, MEMORY_WINDOW, 1, 1, 1, 1), 1, kept, "write while armed");
      expect_inject(inject_value(1, 1, MEMORY_RECORD, 2, 2, 2, 2), 1, kept, "arming while armed");
      expect_inject(inject_value(1, 1, 3, 15, 255, 2, 2), 1, kept, "bad arming while armed");
      write_word(ADDR_ECC_INJECT, 32'h0000_0000, 4'b0000, 1);
      apply_injection();
      expect_word(ADDR_ECC_INJECT, kept & ~32'h1);
      check(ecc.inject == inject_fields(value), "fields changed when applied");

      // Every memory and a double flip, each applied in turn
      for (int memory = 0; memory < ECC_MEMORIES; memory++) begin
        value = inject_value(
            1,
            memory != 1,
            memory,
            STAGES - 1 - memory,
            banks_of(
                memory
            ) - 1,
            $urandom_range(
                63, 0
            ),
            $urandom_range(
                63, 0)
        );
        expect_inject(value, 0, value, "arming each memory");
        check(arm_fields == inject_fields(value), "arm pulse fields differ from the write");
        apply_injection();
        expect_word(ADDR_ECC_INJECT, value & ~32'h1);
      end

      // Without ECC every write is taken without an error and without effect
      write_word(ADDR_ECC_INJECT, 32'h0005_0A01, 4'hF, 0, MINIMAL);
      write_word(ADDR_ECC_INJECT, inject_value(1, 1, 3, 15, 255, 63, 63), 4'hF, 0, MINIMAL);
      write_word(ADDR_ECC_CORRECTED, '1, 4'hF, 0, MINIMAL);
      expect_word(ADDR_ECC_INJECT, '0, 0, MINIMAL);
      expect_word(ADDR_ECC_CORRECTED, '0, 0, MINIMAL);
      check(minimal_arm_pulses == 0 && minimal_ecc.inject == '0, "injection without ECC");
      write_word(ADDR_IRQ_ENABLE, '1, 4'hF, 0, MINIMAL);
      expect_word(ADDR_IRQ_ENABLE, IRQ_ALL_NO_ECC, 0, MINIMAL);
      write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET_NO_ECC, 4'hF, 0, MINIMAL);
      write_word(ADDR_IRQ_ENABLE, '1);
      expect_word(ADDR_IRQ_ENABLE, IRQ_ALL);
      write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);

      // Left armed, for the reset test
      value = inject_value(1, 0, MEMORY_WINDOW, 7, 3, 9, 0);
      expect_inject(value, 0, value, "arming before reset");
    endtask

    static task automatic test_reset_in_transfer();
      count_events(one_event(2), '0, 0, 0);
      @(negedge clk);
      check(irq[FULL], "irq low ahead of reset");
      // Reset lands in the access phase of a read
      psel[FULL] = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = ADDR_ID;
      @(negedge clk);
      penable = 1'b1;
      rst_n   = 1'b0;
      #1;
      check(!pready[FULL] && !pslverr[FULL] && prdata[FULL] == '0 && !irq[FULL],
            "outputs active in the first reset cycle");
      @(negedge clk);
      check(!pready[FULL] && !irq[FULL], "outputs active in reset");
      psel[FULL] = 1'b0;
      penable = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      expect_word(ADDR_STATUS, '0);
      expect_word(ADDR_IRQ_STATUS, '0);
      expect_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
      for (int c = 0; c < COUNTERS; c++) expect_word(counter_address(c), '0);
      // Reset clears the ECC counters, the capture and an injection still armed
      expect_word(ADDR_ECC_CORRECTED, '0);
      expect_word(ADDR_ECC_UNCORRECT, '0);
      expect_word(ADDR_ECC_CAPTURE, '0);
      expect_word(ADDR_ECC_INJECT, '0);
      check(!ecc.inject_arm && ecc.inject == '0, "injection left on the chain after reset");
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int p = 0; p < PROFILES; p++) begin
          expect_lookup(0, bank, p, disabled_profile(p), 0);
        end
      end
    endtask
  endclass

  task automatic test_counters_and_irq();
    event_t all_dec;
    event_t all_enc;
    event_t none;
    logic [APB_DATA_W-1:0] status;
    none = '0;
    all_dec = '0;
    all_dec.dec_frame = 1;
    all_dec.dec_uncorrectable = 1;
    all_dec.dec_desc_invalid = 1;
    all_dec.dec_tlast_early = 1;
    all_dec.dec_tlast_missing = 1;
    all_dec.dec_skipped = STAGE_COUNT_W'(STAGES - 1);
    all_enc = '0;
    all_enc.enc_frame = 1;
    all_enc.enc_desc_invalid = 1;
    all_enc.enc_tlast_early = 1;
    all_enc.enc_tlast_missing = 1;

    regs_test::write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = '0;
    regs_test::expect_counters();
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL, 4'hF, 0, MINIMAL);

    // Each event alone, a few times each. The skipped-stage count takes the bits after the five
    // decoder flags, one at a time.
    for (int e = 0; e < $bits(event_t); e++) begin
      for (int n = 0; n <= e; n++) begin
        if (e < DEC_EVENT_BITS) regs_test::count_events(regs_test::one_event(e), none, 0, 0);
        else regs_test::count_events(none, regs_test::one_event(e), 0, 0);
      end
    end
    // Every number of skipped stages that a decoded frame can have
    for (int skipped = 0; skipped < STAGES; skipped++) begin
      event_t frame;
      frame = '0;
      frame.dec_frame = 1'b1;
      frame.dec_skipped = STAGE_COUNT_W'(skipped);
      regs_test::count_events(frame, none, 0, 0);
    end
    regs_test::expect_word(ADDR_STAGES_SKIPPED, expected_count[STAGES_SKIPPED]);
    regs_test::count_events(all_dec, all_enc, SLOT_SYMBOLS, 1);
    regs_test::count_events(none, none, 17, SLOT_SYMBOLS);
    regs_test::count_events(all_dec, none, 0, 0);
    regs_test::expect_counters();
    regs_test::expect_word(ADDR_IRQ_STATUS, 32'h1FC);
    regs_test::check(irq[FULL], "irq low with enabled sources set");
    regs_test::expect_word(ADDR_CTRL, '0);

    // Without the encoder its events raise nothing
    regs_test::expect_word(ADDR_IRQ_STATUS, 32'h03C, 0, MINIMAL);
    regs_test::check(irq[MINIMAL], "minimal irq low");

    // W1C with strobes, and a source firing in the clearing cycle stays set
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL, 4'b0010);
    regs_test::expect_word(ADDR_IRQ_STATUS, 32'h0FC);
    fork
      regs_test::write_word(ADDR_IRQ_STATUS, APB_DATA_W'(1 << IRQ_DEC_INVALID));
      begin
        @(negedge clk);
        @(negedge clk);
        dec_events.events.dec_desc_invalid = 1'b1;
        @(negedge clk);
        dec_events.events.dec_desc_invalid = 1'b0;
      end
    join
    expected_count[2] = regs_test::saturate(expected_count[2], 1);
    regs_test::expect_word(ADDR_IRQ_STATUS, 32'h0FC);
    regs_test::write_word(ADDR_IRQ_STATUS, APB_DATA_W'(1 << IRQ_DEC_INVALID));
    regs_test::expect_word(ADDR_IRQ_STATUS, 32'h0F8);

    // irq follows the enables
    regs_test::write_word(ADDR_IRQ_ENABLE, '0);
    @(negedge clk);
    regs_test::check(!irq[FULL], "irq with every source disabled");
    regs_test::write_word(ADDR_IRQ_ENABLE, APB_DATA_W'(1 << IRQ_DEC_UNCORRECTABLE));
    @(negedge clk);
    regs_test::check(irq[FULL], "irq missing for DEC_UNCORRECTABLE");
    regs_test::write_word(ADDR_IRQ_STATUS, APB_DATA_W'(1 << IRQ_DEC_UNCORRECTABLE));
    @(negedge clk);
    regs_test::check(!irq[FULL], "irq after clearing its source");
    regs_test::count_events(regs_test::one_event(1), none, 0, 0);
    @(negedge clk);
    regs_test::check(irq[FULL], "irq missing after DEC_UNCORRECTABLE");
    regs_test::write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);
    @(negedge clk);
    regs_test::check(!irq[FULL], "irq after clearing every source");
    regs_test::expect_counters();

    // An event in the cycle of CLEAR_COUNTERS is not counted
    fork
      regs_test::write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
      begin
        @(negedge clk);
        @(negedge clk);
        dec_events.events = all_dec;
        corrected_events.corrected_ones = 5;
        @(negedge clk);
        dec_events.events = '0;
        corrected_events.corrected_ones = 0;
      end
    join
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = '0;
    regs_test::expect_counters();
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);

    // Saturation, from counts placed just below the limit
    @(negedge clk);
    force dut.g_counters.count_q = {COUNTERS{COUNTER_MAX - 32'd1}};
    @(negedge clk);
    release dut.g_counters.count_q;
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = COUNTER_MAX - 32'd1;
    regs_test::count_events(all_dec, all_enc, SLOT_SYMBOLS, 2);
    regs_test::count_events(all_dec, all_enc, 1, 0);
    regs_test::expect_counters();
    for (int c = 0; c < COUNTERS; c++)
      regs_test::check(expected_count[c] == COUNTER_MAX, "saturation model");
    regs_test::write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = '0;
    regs_test::expect_counters();
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);
    regs_test::read_word(ADDR_IRQ_STATUS, status);
    regs_test::check(status == '0, "IRQ_STATUS not clear");
  endtask

  task automatic test_ecc_counting();
    ecc_event_t [STAGES-1:0] events;
    ecc_event_t [STAGES-1:0] first_capture;
    int first_stage;
    logic [APB_DATA_W-1:0] status;

    // Every register mapped and zero, and zero without ECC too
    regs_test::expect_ecc_counters();
    regs_test::expect_word(ADDR_ECC_CAPTURE, '0);
    regs_test::expect_word(ADDR_ECC_INJECT, '0);
    regs_test::expect_word(ADDR_ECC_CORRECTED, '0, 0, MINIMAL);
    regs_test::expect_word(ADDR_ECC_UNCORRECT, '0, 0, MINIMAL);
    regs_test::expect_word(ADDR_ECC_CAPTURE, '0, 0, MINIMAL);
    regs_test::expect_word(ADDR_ECC_INJECT, '0, 0, MINIMAL);
    for (int u = 0; u < UNITS; u++) begin
      for (int address = 'h050; address < 'h060; address += 4) begin
        regs_test::expect_word(APB_ADDR_W'(address), '0, 1, u);
      end
      regs_test::expect_word(12'h070, '0, 1, u);
    end
    regs_test::write_word(ADDR_ECC_CORRECTED, '1);
    regs_test::write_word(ADDR_ECC_CAPTURE, '1);
    regs_test::expect_word(ADDR_ECC_CORRECTED, '0);
    regs_test::expect_word(ADDR_ECC_CAPTURE, '0);

    // Random sets of stages in one cycle: each counter adds the number of stages, and the capture
    // takes the lowest stage of the first set with an uncorrectable word
    first_stage = -1;
    for (int round = 0; round < ECC_ROUNDS; round++) begin
      for (int s = 0; s < STAGES; s++) begin
        events[s] = round == 0 ? regs_test::random_event(1, 1, 0) :
            regs_test::random_event(1'($urandom_range(1, 0)), $urandom_range(3, 0) == 0, 0);
      end
      if (first_stage < 0) begin
        for (int s = STAGES - 1; s >= 0; s--) if (events[s].uncorrectable) first_stage = s;
        first_capture = events;
      end
      regs_test::count_ecc(events);
      if (round % 8 == 0) regs_test::expect_ecc_counters();
    end
    regs_test::expect_ecc_counters();
    regs_test::check(expected_ecc_corrected >= STAGES && first_stage == 0,
                     "first round not counted");
    regs_test::expect_word(ADDR_ECC_CAPTURE, regs_test::capture_value(
                           first_stage, first_capture[first_stage]));

    // Corrected words raise a source that is disabled at reset, uncorrectable ones one that is not
    regs_test::expect_word(ADDR_IRQ_STATUS,
                           APB_DATA_W'(1 << IRQ_ECC_CORRECTED | 1 << IRQ_ECC_UNCORRECTABLE));
    regs_test::check(irq[FULL], "irq low after uncorrectable words");
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);
    events = '0;
    events[5] = regs_test::random_event(1, 0, 0);
    regs_test::count_ecc(events);
    regs_test::expect_word(ADDR_IRQ_STATUS, APB_DATA_W'(1 << IRQ_ECC_CORRECTED));
    regs_test::check(!irq[FULL], "irq for a corrected word with its source disabled");
    regs_test::write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET | APB_DATA_W'(1 << IRQ_ECC_CORRECTED));
    @(negedge clk);
    regs_test::check(irq[FULL], "irq low with ECC_CORRECTED enabled");
    regs_test::write_word(ADDR_IRQ_ENABLE, IRQ_ENABLE_RESET);
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);

    // Latency from the stage's pulse, read inside the unit
    events = '0;
    events[8] = regs_test::random_event(1, 1, 0);
    @(negedge clk);
    ecc.events = events;
    @(negedge clk);
    ecc.events = '0;
    repeat (ECC_REGISTER_LATENCY - 1) @(negedge clk);
    regs_test::check(
        dut.g_ecc.u_ecc_regs.corrected_count_q == regs_test::saturate(expected_ecc_corrected, 1
        ) && dut.g_ecc.u_ecc_regs.uncorrectable_count_q == regs_test::saturate(
        expected_ecc_uncorrect, 1) && dut.interrupts.status[IRQ_ECC_UNCORRECTABLE] && irq[FULL],
        $sformatf("event not counted and raised %0d cycles after its pulse", ECC_REGISTER_LATENCY));
    expected_ecc_corrected = regs_test::saturate(expected_ecc_corrected, 1);
    expected_ecc_uncorrect = regs_test::saturate(expected_ecc_uncorrect, 1);
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);

    // Without ECC nothing is counted, captured or raised
    regs_test::expect_word(ADDR_ECC_CORRECTED, '0, 0, MINIMAL);
    regs_test::expect_word(ADDR_ECC_UNCORRECT, '0, 0, MINIMAL);
    regs_test::expect_word(ADDR_ECC_CAPTURE, '0, 0, MINIMAL);
    regs_test::read_word(ADDR_IRQ_STATUS, status, 0, MINIMAL);
    regs_test::check(status[IRQ_ECC_FATAL:IRQ_ECC_CORRECTED] == '0, "ECC interrupt without ECC");

    // An event in the cycle of CLEAR_COUNTERS is not counted, one in the next cycle is
    events = regs_test::every_stage();
    fork
      regs_test::write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
      begin
        @(negedge clk);
        @(negedge clk);
        ecc.events = events;
        @(negedge clk);
        ecc.events = '0;
      end
    join
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = '0;
    expected_ecc_corrected = '0;
    expected_ecc_uncorrect = '0;
    regs_test::expect_ecc_counters();
    fork
      regs_test::write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
      begin
        repeat (3) @(negedge clk);
        ecc.events = events;
        @(negedge clk);
        ecc.events = '0;
      end
    join
    expected_ecc_corrected = STAGES;
    expected_ecc_uncorrect = STAGES;
    regs_test::expect_ecc_counters();
    regs_test::expect_word(ADDR_CTRL, '0);

    // Saturation, from counts placed just below the limit: 12 stages at once step over it
    @(negedge clk);
    force dut.g_ecc.u_ecc_regs.corrected_count_q = COUNTER_MAX - 32'd5;
    force dut.g_ecc.u_ecc_regs.uncorrectable_count_q = COUNTER_MAX - 32'd1;
    @(negedge clk);
    release dut.g_ecc.u_ecc_regs.corrected_count_q;
    release dut.g_ecc.u_ecc_regs.uncorrectable_count_q;
    expected_ecc_corrected = COUNTER_MAX - 32'd5;
    expected_ecc_uncorrect = COUNTER_MAX - 32'd1;
    events = '0;
    events[0] = regs_test::random_event(1, 0, 0);
    events[11] = regs_test::random_event(1, 0, 0);
    regs_test::count_ecc(events);
    regs_test::expect_ecc_counters();
    regs_test::count_ecc(regs_test::every_stage());
    regs_test::count_ecc(regs_test::every_stage());
    regs_test::expect_ecc_counters();
    regs_test::check(expected_ecc_corrected == COUNTER_MAX && expected_ecc_uncorrect == COUNTER_MAX,
                     "ECC saturation model");
    regs_test::write_word(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
    expected_ecc_corrected = '0;
    expected_ecc_uncorrect = '0;
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = '0;
    regs_test::expect_ecc_counters();
    regs_test::expect_counters();
    regs_test::write_word(ADDR_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_ecc();
    expected_ecc_corrected = '0;
    expected_ecc_uncorrect = '0;
    arm_pulses = 0;
    minimal_arm_pulses = 0;
    test_ecc_counting();
    regs_test::test_ecc_capture();
    regs_test::test_ecc_inject();
    $display("tb_regs: ECC: %0d arm pulses", arm_pulses);
  endtask

  initial begin
    bank_image_t bank1_images;
    cycle   = 0;
    rst_n   = 1'b0;
    paddr   = '0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    for (int u = 0; u < UNITS; u++) psel[u] = 1'b0;
    dec_table.request = 1'b0;
    dec_table.bank = '0;
    dec_table.profile = '0;
    enc_table.request = 1'b0;
    enc_table.bank = '0;
    enc_table.profile = '0;
    dec_bank.in_use = '0;
    enc_bank.in_use = '0;
    dec_events.events = '0;
    enc_events.events = '0;
    corrected_events.corrected_ones = '0;
    corrected_events.corrected_zeros = '0;
    minimal_dec_table.request = 1'b0;
    minimal_dec_table.bank = '0;
    minimal_dec_table.profile = '0;
    minimal_enc_table.request = 1'b0;
    minimal_enc_table.bank = '0;
    minimal_enc_table.profile = '0;
    minimal_dec_bank.in_use = '0;
    minimal_enc_bank.in_use = '0;
    minimal_dec_events.events = '0;
    minimal_enc_events.events = '0;
    minimal_corrected_events.corrected_ones = '0;
    minimal_corrected_events.corrected_zeros = '0;
    ecc.events = '0;
    ecc.inject_applied = 1'b0;
    minimal_ecc.events = '0;
    minimal_ecc.inject_applied = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PROFILES; p++) begin
        for (int w = 0; w < PROFILE_WORDS; w++) shadow[b][p][w] = 'x;
      end
    end

    repeat (4) @(negedge clk);
    regs_test::check(!pready[FULL] && !pslverr[FULL] && prdata[FULL] == '0 && !irq[FULL],
                     "outputs active in reset");
    rst_n = 1'b1;

    regs_test::test_reset_values();
    regs_test::test_register_access();
    regs_test::test_first_commit(bank1_images);
    regs_test::test_rules();
    regs_test::test_in_use(bank1_images);
    regs_test::test_commit_under_reads();
    regs_test::test_irregular_rules();
    regs_test::test_random_degrees();
    test_counters_and_irq();
    test_ecc();
    regs_test::test_reset_in_transfer();

    $display("tb_regs: wait states: register read %0d, write %0d; table read %0d, write %0d",
             wait_states_seen[0][0], wait_states_seen[0][1], wait_states_seen[1][0],
             wait_states_seen[1][1]);
    $display("tb_regs: %0d checks, %0d failed", checks, failures);
    if (failures != 0) $fatal(1, "tb_regs failed");
    $display("PASS");
    $finish;
  end

endmodule
