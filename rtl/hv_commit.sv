// Table commit: delay reduction and rule check of the inactive bank.
// Once no descriptor carries the bank's stamp we read its 256 words in order, one per cycle
// whenever the APB side leaves the RAM read port free. Delay words pass a restoring remainder
// pipeline and each profile is assembled in a staging register, which is copied into the
// compiled store at the profile's last word if the profile passes. The degree rules need every
// rotation of the profile, so we check them from the staging register at that last word. The
// first enabled profile that breaks a rule ends the commit and names its lowest failing rule.
module hv_commit
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned WORD_W = $clog2(PROFILE_WORDS),
    localparam int unsigned TABLE_ADDR_W = BANK_W + PROFILE_W + WORD_W,
    localparam int unsigned RULE_W = 3
) (
    input clk,
    input rst_n,

    // Control
    input request,
    input [BANK_W-1:0] target_bank,
    input [BANKS-1:0] in_use,
    output logic pending,

    // Table RAM read port, shared with APB
    output logic read_enable,
    input read_grant,
    output logic [TABLE_ADDR_W-1:0] read_address,
    input [APB_DATA_W-1:0] read_data,

    // Compiled store write
    output logic store_write,
    output logic [BANK_W-1:0] store_bank,
    output logic [PROFILE_W-1:0] store_profile,
    output logic store_enable,
    output profile_t store_data,

    // Result
    output logic done,
    output logic success,
    output logic [PROFILE_W-1:0] error_profile,
    output logic [RULE_W-1:0] error_rule
);

  // Profile word layout
  localparam int unsigned CFG_WORD = 0;
  localparam int unsigned DELAYS_PER_WORD = 4;
  localparam int unsigned DELAY_FIRST_WORD = 1;
  localparam int unsigned DELAY_WORDS = TABLE_ENTRIES / DELAYS_PER_WORD;
  localparam int unsigned ROTATIONS_PER_WORD = 6;
  localparam int unsigned ROTATION_FIRST_WORD = DELAY_FIRST_WORD + DELAY_WORDS;
  localparam int unsigned LAST_WORD = PROFILE_WORDS - 1;
  localparam int unsigned DELAY_GROUPS = MAX_COLUMNS / DELAYS_PER_WORD;
  localparam int unsigned LAST_ROW_FIRST_WORD = DELAY_FIRST_WORD + (ROWS - 1) * DELAY_GROUPS;

  // CFG word fields
  localparam int unsigned CFG_ENABLE_BIT = 0;
  localparam int unsigned CFG_KSEL_LSB = 4;
  localparam int unsigned CFG_MODULUS_LSB = 8;
  localparam int unsigned CFG_OFFSET_LSB = 16;
  localparam int unsigned CFG_SOFT_SHIFT_LSB = 20;
  localparam int unsigned CFG_GATE_BIT = 24;

  // Rules, numbered from 1 in the status
  localparam int unsigned RULES = 7;
  localparam int unsigned RULE_SUPPORTED = 0;
  localparam int unsigned RULE_PARITY = 1;
  localparam int unsigned RULE_SPACING = 2;
  localparam int unsigned RULE_BANKING = 3;
  localparam int unsigned RULE_PARITY_PRESENT = 4;
  localparam int unsigned RULE_COLUMN_DEGREE = 5;
  localparam int unsigned RULE_ROW_DEGREE = 6;
  localparam int unsigned DEGREE_TREE = 2 ** $clog2(MAX_COLUMNS);

  // Restoring remainder pipeline
  localparam int unsigned REDUCE_STAGES = 4;
  localparam int unsigned STEPS_PER_STAGE = MOTHER_DELAY_W / REDUCE_STAGES;
  localparam int unsigned MIN_MODULUS = 2;

  localparam int unsigned DELTA_W = ROT_W + 1;

  typedef logic [MOTHER_DELAY_W-1:0] mother_delay_t;
  typedef logic [DELAYS_PER_WORD-1:0][MOTHER_DELAY_W-1:0] delay_lanes_t;
  typedef logic [KSELS-1:0][MAX_COLUMNS-1:0] column_table_t;
  typedef logic [KSELS-1:0][ROWS-1:0][MAX_COLUMNS-1:0] parity_table_t;
  typedef logic [KSELS-1:0][DELTA_W-1:0] delta_table_t;
  typedef logic [ROWS-1:0] row_flags_t;
  typedef logic [RULES-1:0] rule_flags_t;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT,
    COMMIT_WALK,
    COMMIT_DRAIN
  } commit_state_e;

  // Per-K constants
  function automatic column_table_t build_column_table();
    column_table_t table_value = '0;
    for (int s = 0; s < KSELS; s++) begin
      for (int k = 0; k < MAX_COLUMNS; k++) begin
        table_value[s][k] = k < columns_of(ksel_e'(s));
      end
    end
    return table_value;
  endfunction

  function automatic parity_table_t build_parity_table();
    parity_table_t table_value = '0;
    for (int s = 0; s < KSELS; s++) begin
      for (int i = 0; i < ROWS; i++) begin
        table_value[s][i][parity_column(ksel_e'(s), i)] = 1'b1;
      end
    end
    return table_value;
  endfunction

  function automatic delta_table_t build_delta_table();
    delta_table_t table_value = '0;
    for (int s = 0; s < KSELS; s++) begin
      table_value[s] = DELTA_W'(delta_of(ksel_e'(s)));
    end
    return table_value;
  endfunction

  function automatic logic [KSELS-1:0] build_supported();
    logic [KSELS-1:0] supported = '0;
    for (int s = 0; s < KSELS; s++) begin
      supported[s] = ksel_supported(ksel_e'(s));
    end
    return supported;
  endfunction

  localparam column_table_t COLUMNS_USED = build_column_table();
  localparam parity_table_t PARITY_COLUMNS = build_parity_table();
  localparam delta_table_t DELTAS = build_delta_table();
  localparam logic [KSELS-1:0] SUPPORTED = build_supported();

  // One restoring remainder step
  function automatic mother_delay_t remainder_step(mother_delay_t remainder, logic dividend_bit,
                                                   logic [MODULUS_W-1:0] modulus);
    logic [MOTHER_DELAY_W:0] shifted;
    shifted = {remainder, dividend_bit};
    if (shifted >= (MOTHER_DELAY_W + 1)'(modulus)) begin
      shifted = shifted - (MOTHER_DELAY_W + 1)'(modulus);
    end
    return shifted[MOTHER_DELAY_W-1:0];
  endfunction

  // Two nonzero delays closer than the spacing
  function automatic logic too_close(delay_t first, delay_t second);
    delay_t difference;
    difference = first > second ? first - second : second - first;
    return first != '0 && second != '0 && difference < DELAY_W'(SPACING);
  endfunction

  // Degree of two or more, by a tree of gates. A count would read an unknown bit as 0 in
  // simulation while the netlist may take it either way.
  function automatic logic two_or_more(logic [MAX_COLUMNS-1:0] bits);
    logic [DEGREE_TREE-1:0] one_seen;
    logic [DEGREE_TREE-1:0] two_seen;
    one_seen = DEGREE_TREE'(bits);
    two_seen = '0;
    for (int width = DEGREE_TREE / 2; width > 0; width /= 2) begin
      for (int node = 0; node < width; node++) begin
        two_seen[node] = two_seen[2*node] | two_seen[2*node+1]
            | (one_seen[2*node] & one_seen[2*node+1]);
        one_seen[node] = one_seen[2*node] | one_seen[2*node+1];
      end
    end
    return two_seen[0];
  endfunction

  // Rules 2 to 4 on the three delays of one column
  function automatic rule_flags_t column_rules(delay_t [ROWS-1:0] delay, row_flags_t parity_row);
    rule_flags_t fail = '0;
    for (int i = 0; i < ROWS; i++) begin
      if (parity_row[i]) begin
        for (int j = 0; j < ROWS; j++) begin
          if ((j == i) != (delay[j] == '0)) fail[RULE_PARITY] = 1'b1;
        end
      end
    end
    for (int j = 0; j < ROWS; j++) begin
      if (delay[j] != '0 && delay[j] < DELAY_W'(SPACING)) fail[RULE_SPACING] = 1'b1;
      if (delay[j][1:0] == 2'd0 && delay[j] != '0) fail[RULE_BANKING] = 1'b1;
      for (int other = j + 1; other < ROWS; other++) begin
        if (too_close(delay[j], delay[other])) fail[RULE_SPACING] = 1'b1;
        if (delay[j][1:0] == delay[other][1:0]) fail[RULE_BANKING] = 1'b1;
      end
    end
    return fail;
  endfunction

  commit_state_e state_q;
  logic [BANK_W-1:0] bank_q;
  logic [PROFILE_W-1:0] walk_profile_q;
  logic [WORD_W-1:0] walk_word_q;
  logic issued;
  logic start;
  logic walking;

  logic data_valid_q;
  logic [PROFILE_W-1:0] data_profile_q;
  logic [WORD_W-1:0] data_word_q;
  logic is_cfg;
  logic profile_end;

  ksel_e staged_ksel_q;
  logic [OFFSET_W-1:0] staged_offset_q;
  logic [SOFT_SHIFT_W-1:0] staged_soft_shift_q;
  logic staged_gate_q;
  logic [MODULUS_W-1:0] staged_modulus_q;
  delay_t [ROWS-1:0][MAX_COLUMNS-1:0] staged_delay_q;
  rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] staged_rotation_q;
  logic enable_q;
  rule_flags_t flags_q;
  rule_flags_t flags_d;
  rule_flags_t profile_flags;
  rule_flags_t degree_fail;
  logic [MAX_COLUMNS-1:0] degree_used_q;
  logic [ROWS-1:0][MAX_COLUMNS-1:0] degree_parity_q;
  logic cfg_fail;
  logic rotation_fail;
  logic profile_fail;

  // Walk. Disabled profiles are read as well, so every commit takes the same 256 reads.
  assign start = state_q == COMMIT_WAIT && !in_use[bank_q];
  assign read_enable = state_q == COMMIT_WALK;
  assign read_address = {bank_q, walk_profile_q, walk_word_q};
  assign issued = read_enable && read_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= COMMIT_IDLE;
      bank_q <= '0;
      walk_profile_q <= '0;
      walk_word_q <= '0;
    end else begin
      unique case (state_q)
        COMMIT_IDLE: begin
          if (request) begin
            state_q <= COMMIT_WAIT;
            bank_q  <= target_bank;
          end
        end
        COMMIT_WAIT: begin
          if (start) begin
            state_q <= COMMIT_WALK;
            walk_profile_q <= '0;
            walk_word_q <= '0;
          end
        end
        COMMIT_WALK: begin
          if (done) begin
            state_q <= COMMIT_IDLE;
          end else if (issued) begin
            {walk_profile_q, walk_word_q} <= {walk_profile_q, walk_word_q} + 1'b1;
            if (&{walk_profile_q, walk_word_q}) state_q <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          if (done) state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  assign pending = state_q != COMMIT_IDLE;
  assign walking = state_q == COMMIT_WALK || state_q == COMMIT_DRAIN;

  // Word returned by the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) data_valid_q <= 1'b0;
    else data_valid_q <= issued && !done;
  end

  always_ff @(posedge clk) begin
    if (issued) begin
      data_profile_q <= walk_profile_q;
      data_word_q <= walk_word_q;
    end
  end

  assign is_cfg = data_valid_q && data_word_q == WORD_W'(CFG_WORD);
  assign profile_end = walking && data_valid_q && data_word_q == WORD_W'(LAST_WORD);

  // Profile configuration
  always_ff @(posedge clk) begin
    if (is_cfg) begin
      staged_ksel_q <= ksel_e'(read_data[CFG_KSEL_LSB+:2]);
      staged_modulus_q <= read_data[CFG_MODULUS_LSB+:MODULUS_W];
      staged_offset_q <= read_data[CFG_OFFSET_LSB+:OFFSET_W];
      staged_soft_shift_q <= read_data[CFG_SOFT_SHIFT_LSB+:SOFT_SHIFT_W];
      staged_gate_q <= read_data[CFG_GATE_BIT];
      degree_used_q <= COLUMNS_USED[read_data[CFG_KSEL_LSB+:2]];
      degree_parity_q <= PARITY_COLUMNS[read_data[CFG_KSEL_LSB+:2]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enable_q <= 1'b0;
    else if (is_cfg) enable_q <= read_data[CFG_ENABLE_BIT];
  end

  always_comb begin
    logic [1:0] ksel_index;
    logic [MODULUS_W-1:0] modulus;
    logic [SOFT_SHIFT_W-1:0] soft_shift;
    ksel_index = read_data[CFG_KSEL_LSB+:2];
    modulus = read_data[CFG_MODULUS_LSB+:MODULUS_W];
    soft_shift = read_data[CFG_SOFT_SHIFT_LSB+:SOFT_SHIFT_W];
    cfg_fail = !SUPPORTED[ksel_index] || modulus < MODULUS_W'(MIN_MODULUS)
        || modulus > MODULUS_W'(MAX_MODULUS) || soft_shift > SOFT_SHIFT_W'(MAX_SOFT_SHIFT);
  end

  // Rotations
  localparam int unsigned ROTATION_WORDS_PER_ROW = MAX_COLUMNS / ROTATIONS_PER_WORD;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int row_word = 0; row_word < ROTATION_WORDS_PER_ROW; row_word++) begin
        if (data_valid_q
            && data_word_q == WORD_W'(ROTATION_FIRST_WORD + row * ROTATION_WORDS_PER_ROW + row_word)
            ) begin
          for (int field = 0; field < ROTATIONS_PER_WORD; field++) begin
            staged_rotation_q[row][row_word*ROTATIONS_PER_WORD+field] <=
                COLUMNS_USED[staged_ksel_q][row_word*ROTATIONS_PER_WORD+field]
                ? read_data[field*ROT_W+:ROT_W] : '0;
          end
        end
      end
    end
  end

  // The absent marker is not a rotation, so only the fields of present entries are bounded.
  always_comb begin
    logic [MAX_COLUMNS-1:0] used;
    logic [DELTA_W-1:0] delta;
    logic [ROTATIONS_PER_WORD-1:0] too_large;
    rotation_t rotation;
    used  = COLUMNS_USED[staged_ksel_q];
    delta = DELTAS[staged_ksel_q];
    for (int field = 0; field < ROTATIONS_PER_WORD; field++) begin
      rotation = read_data[field*ROT_W+:ROT_W];
      too_large[field] = entry_present(rotation) && DELTA_W'(rotation) >= delta;
    end
    rotation_fail = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      for (int row_word = 0; row_word < ROTATION_WORDS_PER_ROW; row_word++) begin
        if (data_valid_q
            && data_word_q == WORD_W'(ROTATION_FIRST_WORD + row * ROTATION_WORDS_PER_ROW + row_word)
            ) begin
          for (int field = 0; field < ROTATIONS_PER_WORD; field++) begin
            if (used[row_word*ROTATIONS_PER_WORD+field] && too_large[field]) rotation_fail = 1'b1;
          end
        end
      end
    end
  end

  // Delay reduction. The modulus comes from the staging register because the delay words of a
  // profile leave the pipeline long before the next profile's CFG word arrives.
  logic reduced_valid;
  logic [WORD_W-1:0] reduced_word;
  delay_lanes_t reduced;

  for (genvar stage = 0; stage < REDUCE_STAGES; stage++) begin : g_reduce
    logic in_valid;
    logic [WORD_W-1:0] in_word;
    delay_lanes_t in_remainder;
    delay_lanes_t in_dividend;
    delay_lanes_t out_remainder;
    delay_lanes_t out_dividend;
    logic valid_q;
    logic [WORD_W-1:0] word_q;
    delay_lanes_t remainder_q;
    delay_lanes_t dividend_q;

    if (stage == 0) begin : g_first
      assign in_valid = data_valid_q && data_word_q >= WORD_W'(DELAY_FIRST_WORD)
          && data_word_q < WORD_W'(ROTATION_FIRST_WORD);
      assign in_word = data_word_q;
      assign in_remainder = '0;
      assign in_dividend = read_data;
    end else begin : g_next
      assign in_valid = g_reduce[stage-1].valid_q;
      assign in_word = g_reduce[stage-1].word_q;
      assign in_remainder = g_reduce[stage-1].remainder_q;
      assign in_dividend = g_reduce[stage-1].dividend_q;
    end

    always_comb begin
      out_remainder = in_remainder;
      out_dividend  = in_dividend;
      for (int lane = 0; lane < DELAYS_PER_WORD; lane++) begin
        for (int step = 0; step < STEPS_PER_STAGE; step++) begin
          out_remainder[lane] = remainder_step(
              out_remainder[lane], out_dividend[lane][MOTHER_DELAY_W-1], staged_modulus_q);
          out_dividend[lane] = out_dividend[lane] << 1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) valid_q <= 1'b0;
      else valid_q <= in_valid;
    end

    always_ff @(posedge clk) begin
      if (in_valid) begin
        word_q <= in_word;
        remainder_q <= out_remainder;
        dividend_q <= out_dividend;
      end
    end
  end

  assign reduced_valid = g_reduce[REDUCE_STAGES-1].valid_q;
  assign reduced_word = g_reduce[REDUCE_STAGES-1].word_q;
  assign reduced = g_reduce[REDUCE_STAGES-1].remainder_q;

  logic unused_dividend;
  assign unused_dividend = ^g_reduce[REDUCE_STAGES-1].dividend_q;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int group = 0; group < DELAY_GROUPS; group++) begin
        if (reduced_valid
            && reduced_word == WORD_W'(DELAY_FIRST_WORD + row * DELAY_GROUPS + group)) begin
          for (int lane = 0; lane < DELAYS_PER_WORD; lane++) begin
            staged_delay_q[row][group*DELAYS_PER_WORD+lane] <=
                COLUMNS_USED[staged_ksel_q][group*DELAYS_PER_WORD+lane]
                ? reduced[lane][DELAY_W-1:0] : '0;
          end
        end
      end
    end
  end

  // Column rules as the last row of a column group leaves the pipeline. Rows 0 and 1 of the
  // group are already staged because their words come earlier in the walk.
  logic column_check;
  delay_t [DELAYS_PER_WORD-1:0][ROWS-1:0] column_delay;
  row_flags_t [DELAYS_PER_WORD-1:0] column_parity;
  logic [DELAYS_PER_WORD-1:0] column_used;
  rule_flags_t column_fail;

  always_comb begin
    logic [MAX_COLUMNS-1:0] used;
    logic [ROWS-1:0][MAX_COLUMNS-1:0] parity;
    used = COLUMNS_USED[staged_ksel_q];
    parity = PARITY_COLUMNS[staged_ksel_q];
    column_check = 1'b0;
    column_delay = '0;
    column_parity = '0;
    column_used = '0;
    for (int group = 0; group < DELAY_GROUPS; group++) begin
      if (reduced_valid && reduced_word == WORD_W'(LAST_ROW_FIRST_WORD + group)) begin
        column_check = 1'b1;
        for (int lane = 0; lane < DELAYS_PER_WORD; lane++) begin
          for (int row = 0; row < ROWS - 1; row++) begin
            column_delay[lane][row] = staged_delay_q[row][group*DELAYS_PER_WORD+lane];
          end
          for (int i = 0; i < ROWS; i++) begin
            column_parity[lane][i] = parity[i][group*DELAYS_PER_WORD+lane];
          end
          column_used[lane] = used[group*DELAYS_PER_WORD+lane];
        end
      end
    end
    for (int lane = 0; lane < DELAYS_PER_WORD; lane++) begin
      column_delay[lane][ROWS-1] = reduced[lane][DELAY_W-1:0];
    end
  end

  always_comb begin
    column_fail = '0;
    for (int lane = 0; lane < DELAYS_PER_WORD; lane++) begin
      if (column_check && column_used[lane]) begin
        column_fail = column_fail | column_rules(column_delay[lane], column_parity[lane]);
      end
    end
  end

  // Degree rules on the staged rotations. The last rotation word comes ahead of the unused last
  // word, so the whole profile is staged when its last word arrives. These rules decide the store
  // write at that word, so their column masks have registers of their own, away from the heavily
  // loaded K decode of the staging.
  always_comb begin
    logic [ROWS-1:0][MAX_COLUMNS-1:0] present;
    logic [MAX_COLUMNS-1:0] column_present;
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        present[row][column] = degree_used_q[column] &&
            entry_present(staged_rotation_q[row][column]);
      end
    end

    degree_fail = '0;
    for (int row = 0; row < ROWS; row++) begin
      degree_fail[RULE_PARITY_PRESENT] |= |(degree_parity_q[row] & ~present[row]);
      degree_fail[RULE_ROW_DEGREE] |= !two_or_more(present[row]);
    end
    for (int column = 0; column < MAX_COLUMNS; column++) begin
      column_present = '0;
      for (int row = 0; row < ROWS; row++) column_present[row] = present[row][column];
      degree_fail[RULE_COLUMN_DEGREE] |= degree_used_q[column] && !two_or_more(column_present);
    end
  end

  // Sticky rule flags of the profile in the walk
  always_comb begin
    flags_d = flags_q;
    if (is_cfg) flags_d[RULE_SUPPORTED] = flags_d[RULE_SUPPORTED] | cfg_fail;
    flags_d[RULE_SUPPORTED] = flags_d[RULE_SUPPORTED] | rotation_fail;
    flags_d = flags_d | column_fail;
    if (start || profile_end) flags_d = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flags_q <= '0;
    else flags_q <= flags_d;
  end

  // Profile result. A passing profile goes straight into the committed bank's store: no
  // descriptor carries that bank, and a refused commit leaves entries that nothing looks up.
  assign profile_flags = flags_q | degree_fail;
  assign profile_fail = enable_q && profile_flags != '0;
  assign done = profile_end && (profile_fail || data_profile_q == PROFILE_W'(PROFILES - 1));
  assign success = !profile_fail;
  assign error_profile = data_profile_q;

  always_comb begin
    error_rule = '0;
    for (int rule = RULES - 1; rule >= 0; rule--) begin
      if (profile_flags[rule]) error_rule = RULE_W'(rule + 1);
    end
  end

  assign store_write = profile_end && !profile_fail;
  assign store_bank = bank_q;
  assign store_profile = data_profile_q;
  assign store_enable = enable_q;
  assign store_data.gate = staged_gate_q;
  assign store_data.ksel = staged_ksel_q;
  assign store_data.offset = staged_offset_q;
  assign store_data.soft_shift = staged_soft_shift_q;
  assign store_data.modulus = staged_modulus_q;
  assign store_data.delay = staged_delay_q;
  assign store_data.rotation = staged_rotation_q;

endmodule
