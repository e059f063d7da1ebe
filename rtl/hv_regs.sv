// Register file: table banks, commit control, status and counters, with the APB completer in
// hv_apb_completer, the interrupt registers in hv_irq_unit and the window memory ECC registers in
// hv_ecc_regs.
// Table words of both banks are kept in one RAM, and the compiled profiles that the table
// ports answer from are held in flops that only a commit writes. APB takes the RAM read port
// in the setup phase of every table access, and the commit walk has it in every other cycle.
// Register accesses and table writes complete with no wait state, table reads with one.
module hv_regs
  import hv_pkg::*;
#(
    parameter bit ENCODER_EN = 1,
    parameter bit STATS_EN = 1,
    parameter bit SHORTENING_EN = 1,
    parameter bit SOFT_EN = 1,
    parameter bit ECC_EN = 1
) (
    input clk,
    input rst_n,

    // APB4
    input [APB_ADDR_W-1:0] paddr,
    input psel,
    input penable,
    input pwrite,
    input [APB_DATA_W-1:0] pwdata,
    input [APB_DATA_W/8-1:0] pstrb,
    input [2:0] pprot,
    output [APB_DATA_W-1:0] prdata,
    output pready,
    output pslverr,
    output irq,

    // Profile lookups
    hv_table_if.provider dec_table,
    hv_table_if.provider enc_table,

    // Active bank and stamps
    hv_bank_if.registers dec_bank,
    hv_bank_if.registers enc_bank,

    // Events
    hv_event_if.sink dec_events,
    hv_event_if.sink corrected_events,
    hv_event_if.sink enc_events,

    // Window memory ECC
    hv_ecc_if.registers ecc
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned WORD_W = $clog2(PROFILE_WORDS);
  localparam int unsigned TABLE_ADDR_W = BANK_W + PROFILE_W + WORD_W;
  localparam int unsigned TABLE_DEPTH = BANKS * PROFILES * PROFILE_WORDS;
  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned TABLE_SELECT_BIT = APB_ADDR_W - 1;
  localparam int unsigned RULE_W = 3;

  // Register word indices
  localparam logic [INDEX_W-1:0] INDEX_ID = INDEX_W'('h000 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_BUILD = INDEX_W'('h004 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_CTRL = INDEX_W'('h008 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_STATUS = INDEX_W'('h00C >> 2);
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = INDEX_W'('h010 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_IRQ_ENABLE = INDEX_W'('h014 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_COUNTER_FIRST = INDEX_W'('h020 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_ECC_CORRECTED = INDEX_W'('h060 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_ECC_UNCORRECT = INDEX_W'('h064 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_ECC_CAPTURE = INDEX_W'('h068 >> 2);
  localparam logic [INDEX_W-1:0] INDEX_ECC_INJECT = INDEX_W'('h06C >> 2);

  // CTRL fields
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;
  localparam int unsigned CTRL_CLEAR_ECC_CAPTURE = 2;

  // Interrupt sources
  localparam int unsigned IRQ_SOURCES = 12;
  localparam int unsigned IRQ_COMMIT_DONE = 0;
  localparam int unsigned IRQ_COMMIT_FAIL = 1;
  localparam int unsigned IRQ_DEC_INVALID = 2;
  localparam int unsigned IRQ_DEC_EARLY = 3;
  localparam int unsigned IRQ_DEC_MISSING = 4;
  localparam int unsigned IRQ_DEC_UNCORRECTABLE = 5;
  localparam int unsigned IRQ_ENC_INVALID = 6;
  localparam int unsigned IRQ_ENC_EARLY = 7;
  localparam int unsigned IRQ_ENC_MISSING = 8;
  localparam int unsigned IRQ_ECC_CORRECTED = 9;
  localparam int unsigned IRQ_ECC_UNCORRECTABLE = 10;
  localparam int unsigned IRQ_ECC_FATAL = 11;

  // Without ECC its three sources do not exist, and their enables read 0
  localparam logic [IRQ_SOURCES-1:0] IRQ_PRESENT = ECC_EN ? 12'hFFF : 12'h1FF;
  localparam logic [IRQ_SOURCES-1:0] IRQ_ENABLE_RESET = 12'hDDE & IRQ_PRESENT;

  // Counters in address order
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNT_DEC_FRAMES = 0;
  localparam int unsigned COUNT_DEC_UNCORRECT = 1;
  localparam int unsigned COUNT_DEC_INVALID = 2;
  localparam int unsigned COUNT_DEC_EARLY = 3;
  localparam int unsigned COUNT_DEC_MISSING = 4;
  localparam int unsigned COUNT_ENC_FRAMES = 5;
  localparam int unsigned COUNT_ENC_INVALID = 6;
  localparam int unsigned COUNT_ENC_EARLY = 7;
  localparam int unsigned COUNT_ENC_MISSING = 8;
  localparam int unsigned COUNT_CORRECTED_ONES = 9;
  localparam int unsigned COUNT_CORRECTED_ZEROS = 10;
  localparam int unsigned COUNT_STAGES_SKIPPED = 11;

  // Identification
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4856_4643;
  localparam bit ABSENT_ENTRIES = 1'b1;
  localparam bit STAGE_GATING = 1'b1;

  function automatic logic [KSELS-1:0] supported_columns();
    logic [KSELS-1:0] supported;
    for (int s = 0; s < KSELS; s++) supported[s] = ksel_supported(ksel_e'(s));
    return supported;
  endfunction

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    1'b0,
    STAGE_GATING,
    ECC_EN,
    ABSENT_ENTRIES,
    supported_columns(),
    SOFT_EN,
    SHORTENING_EN,
    STATS_EN,
    ENCODER_EN,
    4'(STAGES),
    8'(MAX_MEMORY),
    8'(SLOT_SYMBOLS)
  };

  function automatic logic [COUNTER_W-1:0] saturating_add(logic [COUNTER_W-1:0] value,
                                                          logic [COUNT_W-1:0] increment);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(increment);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  // Write data in the bytes under their strobes, the old value elsewhere
  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_value,
                                                        logic [APB_DATA_W-1:0] new_value,
                                                        logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic request_table;
  logic register_write;
  logic ctrl_write;

  logic address_table;
  logic [INDEX_W-1:0] address_index;
  logic [BANK_W-1:0] address_bank;
  logic register_mapped;
  logic register_refused;
  logic [APB_DATA_W-1:0] register_value;
  logic access_error;

  logic ram_write_enable;
  logic [TABLE_ADDR_W-1:0] ram_write_address;
  logic [APB_DATA_W-1:0] ram_write_data;
  logic ram_read_enable;
  logic [TABLE_ADDR_W-1:0] ram_read_address;
  logic [APB_DATA_W-1:0] ram_read_data;
  logic apb_ram_read;

  logic [BANK_W-1:0] active_q;
  logic [BANK_W-1:0] inactive_bank;
  logic [BANKS-1:0] in_use;
  logic [BANKS-1:0] locked;

  logic commit_request;
  logic commit_pending;
  logic commit_read_enable;
  logic [TABLE_ADDR_W-1:0] commit_read_address;
  logic commit_done;
  logic commit_success;
  logic [PROFILE_W-1:0] commit_error_profile;
  logic [RULE_W-1:0] commit_error_rule;
  logic commit_error_q;
  logic [PROFILE_W-1:0] error_profile_q;
  logic [RULE_W-1:0] error_rule_q;

  logic store_write;
  logic [BANK_W-1:0] store_bank;
  logic [PROFILE_W-1:0] store_profile;
  logic store_enable;
  profile_t store_data;

  logic enc_present;
  logic [IRQ_SOURCES-1:0] irq_set;

  logic clear_counters;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_increment;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count;

  logic ecc_inject_refused;
  logic ecc_inject_write;
  logic ecc_clear_capture;
  logic [APB_DATA_W-1:0] ecc_corrected_word;
  logic [APB_DATA_W-1:0] ecc_uncorrectable_word;
  logic [APB_DATA_W-1:0] ecc_capture_word;
  logic [APB_DATA_W-1:0] ecc_inject_word;
  logic ecc_fatal;
  logic ecc_irq_corrected;
  logic ecc_irq_uncorrectable;
  logic ecc_irq_fatal;

  hv_apb_if apb ();
  hv_reg_access_if access ();
  hv_irq_if #(.SOURCES(IRQ_SOURCES)) interrupts ();

  // APB
  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  hv_apb_completer u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .access(access)
  );

  // Address decode in the setup phase
  assign address_table = paddr[TABLE_SELECT_BIT];
  assign address_index = paddr[APB_ADDR_W-1:2];
  assign address_bank  = paddr[TABLE_SELECT_BIT-1-:BANK_W];

  always_comb begin
    register_mapped  = 1'b1;
    register_refused = 1'b0;
    register_value   = '0;
    case (address_index)
      INDEX_ID: register_value = ID_VALUE;
      INDEX_BUILD: register_value = BUILD_VALUE;
      INDEX_CTRL: register_value[CTRL_COMMIT] = commit_pending;
      INDEX_STATUS: begin
        register_value[0] = active_q;
        register_value[1] = commit_pending;
        register_value[2] = in_use[inactive_bank];
        register_value[3] = commit_error_q;
        register_value[4] = ecc_fatal;
        register_value[8+:PROFILE_W] = error_profile_q;
        register_value[12+:RULE_W] = error_rule_q;
      end
      INDEX_IRQ_STATUS: register_value[IRQ_SOURCES-1:0] = interrupts.status;
      INDEX_IRQ_ENABLE: register_value[IRQ_SOURCES-1:0] = interrupts.enable;
      INDEX_ECC_CORRECTED: register_value = ecc_corrected_word;
      INDEX_ECC_UNCORRECT: register_value = ecc_uncorrectable_word;
      INDEX_ECC_CAPTURE: register_value = ecc_capture_word;
      INDEX_ECC_INJECT: begin
        register_value   = ecc_inject_word;
        register_refused = pwrite && ecc_inject_refused;
      end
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

  assign access_error = address_table ? pwrite && locked[address_bank] :
      !register_mapped || register_refused;

  // Answer in the setup phase. A table read is late, since its RAM word arrives a cycle later.
  assign access.error = access_error;
  assign access.read_value = register_value;
  assign access.late = address_table && !pwrite;
  assign access.late_value = ram_read_data;

  // Writes take effect in the access phase. The table select is the top bit of the word index.
  assign request_table = access.index[TABLE_SELECT_BIT-2];
  assign register_write = access.write && !request_table;

  // Table RAM. Its macros have no byte mask, so a table write merges its strobes with the word
  // read in its setup phase.
  assign apb_ram_read = access.setup && address_table;
  assign ram_read_enable = apb_ram_read || commit_read_enable;
  assign ram_read_address = apb_ram_read ? address_index[TABLE_ADDR_W-1:0] : commit_read_address;
  assign ram_write_enable = access.write && request_table;
  assign ram_write_address = access.index[TABLE_ADDR_W-1:0];
  assign ram_write_data = merge_bytes(ram_read_data, access.data, access.mask);

  hv_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(APB_DATA_W)
  ) u_table_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(ram_write_enable),
      .write_address(ram_write_address),
      .write_data(ram_write_data),
      .read_enable(ram_read_enable),
      .read_address(ram_read_address),
      .read_data(ram_read_data)
  );

  // Banks and locks
  assign inactive_bank = ~active_q;
  assign in_use = dec_bank.in_use | (ENCODER_EN ? enc_bank.in_use : '0);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      locked[b] = active_q == BANK_W'(b) || (commit_pending && inactive_bank == BANK_W'(b))
          || in_use[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) active_q <= '0;
    else if (commit_done && commit_success) active_q <= inactive_bank;
  end

  assign dec_bank.active = active_q;
  assign enc_bank.active = active_q;

  // Commit. CTRL fields are all in its first byte.
  assign ctrl_write = register_write && access.index == INDEX_CTRL && access.strobe[0];
  assign commit_request = ctrl_write && access.data[CTRL_COMMIT];

  hv_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .request(commit_request),
      .target_bank(inactive_bank),
      .in_use(in_use),
      .pending(commit_pending),
      .read_enable(commit_read_enable),
      .read_grant(!apb_ram_read),
      .read_address(commit_read_address),
      .read_data(ram_read_data),
      .store_write(store_write),
      .store_bank(store_bank),
      .store_profile(store_profile),
      .store_enable(store_enable),
      .store_data(store_data),
      .done(commit_done),
      .success(commit_success),
      .error_profile(commit_error_profile),
      .error_rule(commit_error_rule)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_error_q <= 1'b0;
      error_profile_q <= '0;
      error_rule_q <= '0;
    end else if (commit_done) begin
      commit_error_q <= !commit_success;
      error_profile_q <= commit_success ? '0 : commit_error_profile;
      error_rule_q <= commit_success ? '0 : commit_error_rule;
    end
  end

  hv_profile_store #(
      .ENCODER_EN(ENCODER_EN)
  ) u_profile_store (
      .clk(clk),
      .rst_n(rst_n),
      .store_write(store_write),
      .store_bank(store_bank),
      .store_profile(store_profile),
      .store_enable(store_enable),
      .store_data(store_data),
      .dec_table(dec_table),
      .enc_table(enc_table)
  );

  // Decoder frame events come from the egress, corrected counts from the syndrome unit.
  assign enc_present = ENCODER_EN;

  // Interrupt
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMMIT_DONE] = commit_done && commit_success;
    irq_set[IRQ_COMMIT_FAIL] = commit_done && !commit_success;
    irq_set[IRQ_DEC_INVALID] = dec_events.events.dec_desc_invalid;
    irq_set[IRQ_DEC_EARLY] = dec_events.events.dec_tlast_early;
    irq_set[IRQ_DEC_MISSING] = dec_events.events.dec_tlast_missing;
    irq_set[IRQ_DEC_UNCORRECTABLE] = dec_events.events.dec_uncorrectable;
    irq_set[IRQ_ENC_INVALID] = enc_present && enc_events.events.enc_desc_invalid;
    irq_set[IRQ_ENC_EARLY] = enc_present && enc_events.events.enc_tlast_early;
    irq_set[IRQ_ENC_MISSING] = enc_present && enc_events.events.enc_tlast_missing;
    irq_set[IRQ_ECC_CORRECTED] = ecc_irq_corrected;
    irq_set[IRQ_ECC_UNCORRECTABLE] = ecc_irq_uncorrectable;
    irq_set[IRQ_ECC_FATAL] = ecc_irq_fatal;
  end

  assign interrupts.set = irq_set;
  assign irq = interrupts.irq;

  hv_irq_unit #(
      .SOURCES(IRQ_SOURCES),
      .STATUS_INDEX(INDEX_IRQ_STATUS),
      .ENABLE_INDEX(INDEX_IRQ_ENABLE),
      .PRESENT(IRQ_PRESENT),
      .ENABLE_RESET(IRQ_ENABLE_RESET)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .interrupts(interrupts)
  );

  // Statistics
  assign clear_counters = ctrl_write && access.data[CTRL_CLEAR_COUNTERS];

  always_comb begin
    count_increment = '0;
    count_increment[COUNT_DEC_FRAMES] = COUNT_W'(dec_events.events.dec_frame);
    count_increment[COUNT_DEC_UNCORRECT] = COUNT_W'(dec_events.events.dec_uncorrectable);
    count_increment[COUNT_DEC_INVALID] = COUNT_W'(dec_events.events.dec_desc_invalid);
    count_increment[COUNT_DEC_EARLY] = COUNT_W'(dec_events.events.dec_tlast_early);
    count_increment[COUNT_DEC_MISSING] = COUNT_W'(dec_events.events.dec_tlast_missing);
    count_increment[COUNT_ENC_FRAMES] = COUNT_W'(enc_present && enc_events.events.enc_frame);
    count_increment[COUNT_ENC_INVALID] = COUNT_W'(enc_present && enc_events.events.enc_desc_invalid);
    count_increment[COUNT_ENC_EARLY] = COUNT_W'(enc_present && enc_events.events.enc_tlast_early);
    count_increment[COUNT_ENC_MISSING] = COUNT_W'(enc_present && enc_events.events.enc_tlast_missing);
    count_increment[COUNT_CORRECTED_ONES] = corrected_events.corrected_ones;
    count_increment[COUNT_CORRECTED_ZEROS] = corrected_events.corrected_zeros;
    count_increment[COUNT_STAGES_SKIPPED] = COUNT_W'(dec_events.events.dec_skipped);
  end

  if (STATS_EN) begin : g_counters
    logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

    always_ff @(posedge clk) begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (!rst_n || clear_counters) count_q[c] <= '0;
        else count_q[c] <= saturating_add(count_q[c], count_increment[c]);
      end
    end

    assign count = count_q;
  end else begin : g_no_counters
    logic unused_counts;
    assign unused_counts = ^{count_increment, clear_counters};
    assign count = '0;
  end

  // Window memory ECC
  assign ecc_inject_write  = register_write && access.index == INDEX_ECC_INJECT;
  assign ecc_clear_capture = ctrl_write && access.data[CTRL_CLEAR_ECC_CAPTURE];

  if (ECC_EN) begin : g_ecc
    hv_ecc_regs u_ecc_regs (
        .clk(clk),
        .rst_n(rst_n),
        .ecc(ecc),
        .setup_data(pwdata),
        .setup_strobe(pstrb),
        .inject_refused(ecc_inject_refused),
        .inject_write(ecc_inject_write),
        .write_data(access.data),
        .write_strobe(access.strobe),
        .clear_counters(clear_counters),
        .clear_capture(ecc_clear_capture),
        .corrected_word(ecc_corrected_word),
        .uncorrectable_word(ecc_uncorrectable_word),
        .capture_word(ecc_capture_word),
        .inject_word(ecc_inject_word),
        .fatal(ecc_fatal),
        .irq_corrected(ecc_irq_corrected),
        .irq_uncorrectable(ecc_irq_uncorrectable),
        .irq_fatal(ecc_irq_fatal)
    );
  end else begin : g_no_ecc
    logic unused_ecc;
    assign unused_ecc = ^{ecc.events, ecc.inject_applied, ecc_inject_write, ecc_clear_capture, access.strobe};
    assign ecc.inject_arm = 1'b0;
    assign ecc.inject = '0;
    assign ecc_inject_refused = 1'b0;
    assign ecc_corrected_word = '0;
    assign ecc_uncorrectable_word = '0;
    assign ecc_capture_word = '0;
    assign ecc_inject_word = '0;
    assign ecc_fatal = 1'b0;
    assign ecc_irq_corrected = 1'b0;
    assign ecc_irq_uncorrectable = 1'b0;
    assign ecc_irq_fatal = 1'b0;
  end

endmodule
