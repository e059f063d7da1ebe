// Residue-banked posterior window of one stage
//
// Slots take window addresses from a free-running counter, one per advance, and are kept in
// natural order in four banks by address modulo 4, each split into parts that belong to one
// column. Per advance the nonzero taps of the check slot and the exit read their banks, and
// WRITEBACK_DELAY advances later the same banks are written at the same words: the tap
// write-backs, and the entering slot in the exit's word, updated by its delay-0 tap or unchanged.
// The banking rule keeps every bank to one read and one write per advance. With ECC every bank
// word is a SECDED codeword, corrected on its way into the read register.
module hv_window_mem
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned FLIP_W = 2 ** ECC_BIT_W
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Entering slot, step 0
    input  posterior_slot_t entry_posterior,
    output slot_address_t   entry_address,

    // Taps of the check slot in step 0
    input logic read_slot_valid,
    input ksel_e read_ksel,
    input delay_t [ROWS-1:0][MAX_COLUMNS-1:0] read_delay,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] read_in_frame,

    // Tap data in natural order and the exit slot, step STEP_READ
    output posterior_slot_t [ROWS-1:0] tap_posterior,
    output posterior_slot_t exit_posterior,

    // Taps of the check slot in step STEP_WRITE_TAPS
    input logic write_slot_valid,
    input logic write_slot_frame,
    input ksel_e write_ksel,
    input delay_t [ROWS-1:0][MAX_COLUMNS-1:0] write_delay,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] write_in_frame,

    // Updated tap data in natural order, step STEP_WRITE_TAPS + 1
    input posterior_slot_t [ROWS-1:0] write_posterior,

    // What the reads found, step STEP_READ: the taps, and the exit when it counts
    input  logic       exit_live,
    output ecc_flags_t tap_flags,
    output ecc_flags_t exit_flags,

    // Counted reads of an advance, two cycles after it, with the first uncorrectable bank word
    output logic report_corrected,
    output logic report_uncorrectable,
    output logic [ECC_BANK_W-1:0] report_bank,
    output word_t report_word,

    // Armed injection, taken by the first write of its bank that holds a frame slot
    input logic inject_pending,
    input logic [ECC_BANK_W-1:0] inject_bank,
    input logic [FLIP_W-1:0] inject_flip,
    output logic inject_taken,
    output logic inject_written
);

  localparam int unsigned ENTRY_STEPS = STEP_WRITE - 2;

  typedef enum logic [1:0] {
    SOURCE_ROW0  = 2'd0,
    SOURCE_ROW1  = 2'd1,
    SOURCE_ROW2  = 2'd2,
    SOURCE_ENTRY = 2'd3
  } source_e;

  function automatic slot_address_t next_address(slot_address_t address);
    return address == slot_address_t'(WINDOW - 1) ? '0 : address + 1'b1;
  endfunction

  // Slot counters; the write side runs STEP_WRITE_TAPS slots behind
  slot_address_t writeback_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_address <= '0;
      writeback_address <= slot_address_t'(WINDOW - STEP_WRITE_TAPS);
    end else if (advance) begin
      entry_address <= next_address(entry_address);
      writeback_address <= next_address(writeback_address);
    end
  end

  // Entering slot pipeline
  posterior_slot_t entry_pipe[1:ENTRY_STEPS];

  always_ff @(posedge clk) begin
    if (advance) begin
      entry_pipe[1] <= entry_posterior;
      for (int step = 2; step <= ENTRY_STEPS; step++) begin
        entry_pipe[step] <= entry_pipe[step-1];
      end
    end
  end

  // Read addressing
  logic read_bank_enable[RESIDUES][PARTS];
  word_t read_bank_word[RESIDUES][PARTS];
  logic [ROWS-1:0] read_bank_row[RESIDUES][PARTS];
  logic read_bank_slot[RESIDUES][PARTS];
  residue_t read_part_residue[ROWS][PARTS];
  logic read_part_zero[ROWS][PARTS];
  logic read_part_in_frame[ROWS][PARTS];

  hv_window_taps read_taps (
      .slot_address(entry_address),
      .slot_valid(read_slot_valid),
      .ksel(read_ksel),
      .delay(read_delay),
      .in_frame(read_in_frame),
      .bank_enable(read_bank_enable),
      .bank_word(read_bank_word),
      .bank_row(read_bank_row),
      .bank_slot(read_bank_slot),
      .part_residue(read_part_residue),
      .part_zero(read_part_zero),
      .part_in_frame(read_part_in_frame)
  );

  logic read_enable_q[RESIDUES][PARTS];
  word_t read_word_q[RESIDUES][PARTS];
  residue_t tap_residue_q[1:STEP_READ][ROWS][PARTS];
  logic tap_zero_q[1:STEP_READ][ROWS][PARTS];
  residue_t exit_residue_q[1:STEP_READ];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_enable_q <= '{default: '0};
    end else if (advance) begin
      read_enable_q <= read_bank_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      read_word_q <= read_bank_word;
      tap_residue_q[1] <= read_part_residue;
      tap_zero_q[1] <= read_part_zero;
      exit_residue_q[1] <= entry_address[RESIDUE_W-1:0];
      for (int step = 2; step <= STEP_READ; step++) begin
        tap_residue_q[step] <= tap_residue_q[step-1];
        tap_zero_q[step] <= tap_zero_q[step-1];
        exit_residue_q[step] <= exit_residue_q[step-1];
      end
    end
  end

  // Write addressing
  logic write_bank_enable[RESIDUES][PARTS];
  word_t write_bank_word[RESIDUES][PARTS];
  logic [ROWS-1:0] write_bank_row[RESIDUES][PARTS];
  logic write_bank_slot[RESIDUES][PARTS];
  residue_t write_part_residue[ROWS][PARTS];
  logic write_part_zero[ROWS][PARTS];
  logic write_part_in_frame[ROWS][PARTS];

  hv_window_taps write_taps (
      .slot_address(writeback_address),
      .slot_valid(write_slot_valid),
      .ksel(write_ksel),
      .delay(write_delay),
      .in_frame(write_in_frame),
      .bank_enable(write_bank_enable),
      .bank_word(write_bank_word),
      .bank_row(write_bank_row),
      .bank_slot(write_bank_slot),
      .part_residue(write_part_residue),
      .part_zero(write_part_zero),
      .part_in_frame(write_part_in_frame)
  );

  // Flags that only the other side or the bound checker reads
  logic unused_taps;

  always_comb begin
    unused_taps = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      for (int part = 0; part < PARTS; part++) begin
        unused_taps ^= read_part_in_frame[row][part] ^ ^write_part_residue[row][part];
      end
    end
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int part = 0; part < PARTS; part++) begin
        unused_taps ^= read_bank_slot[residue][part] ^ ^read_bank_row[residue][part];
      end
    end
  end

  // The entry bank takes the delay-0 row when the column has one
  source_e write_bank_source[RESIDUES][PARTS];

  always_comb begin
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int part = 0; part < PARTS; part++) begin
        write_bank_source[residue][part] = SOURCE_ENTRY;
        for (int row = 0; row < ROWS; row++) begin
          if (write_bank_row[residue][part][row] ||
              (write_bank_slot[residue][part] && write_part_zero[row][part] &&
               write_part_in_frame[row][part])) begin
            write_bank_source[residue][part] = source_e'(row);
          end
        end
      end
    end
  end

  logic write_select_enable_q[RESIDUES][PARTS];
  word_t write_select_word_q[RESIDUES][PARTS];
  source_e write_select_source_q[RESIDUES][PARTS];
  logic write_enable_q[RESIDUES][PARTS];
  word_t write_word_q[RESIDUES][PARTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_select_enable_q <= '{default: '0};
      write_enable_q <= '{default: '0};
    end else if (advance) begin
      write_select_enable_q <= write_bank_enable;
      write_enable_q <= write_select_enable_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      write_select_word_q <= write_bank_word;
      write_select_source_q <= write_bank_source;
      write_word_q <= write_select_word_q;
    end
  end

  // Read flags of every bank, numbered 4 * part + residue
  logic [ECC_WINDOW_BANKS-1:0] bank_corrected;
  logic [ECC_WINDOW_BANKS-1:0] bank_uncorrectable;
  logic [ECC_WINDOW_BANKS-1:0] bank_flip;

  // Banks, write data and read data, part by part
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    localparam int unsigned First = part_first(part);
    localparam int unsigned Lanes = part_lanes(part);
    localparam int unsigned PartW = Lanes * POST_W;

    logic [PartW-1:0] read_data[RESIDUES];

    for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_residue
      localparam int unsigned Bank = RESIDUES * part + residue;

      if (ECC_EN) begin : g_codeword
        localparam int unsigned CodeW = PartW + hv_prim_pkg::secded_check_bits(PartW);

        logic [PartW-1:0] write_source;
        logic [CodeW-1:0] source_code;
        logic [CodeW-1:0] write_code_q;

        always_comb begin
          case (write_select_source_q[residue][part])
            SOURCE_ROW0: write_source = write_posterior[0][First+:Lanes];
            SOURCE_ROW1: write_source = write_posterior[1][First+:Lanes];
            SOURCE_ROW2: write_source = write_posterior[2][First+:Lanes];
            default: write_source = entry_pipe[ENTRY_STEPS][First+:Lanes];
          endcase
        end

        hv_secded_encode #(
            .DATA_W(PartW)
        ) encode (
            .data(write_source),
            .codeword(source_code)
        );

        always_ff @(posedge clk) begin
          if (advance) begin
            write_code_q <= source_code;
          end
        end

        hv_ram_1r1w_secded #(
            .DEPTH (WINDOW_WORDS),
            .DATA_W(PartW)
        ) bank_ram (
            .clk(clk),
            .rst_n(rst_n),
            .write_enable(advance && write_enable_q[residue][part]),
            .write_address(write_word_q[residue][part]),
            .write_codeword(write_code_q),
            .write_flip(bank_flip[Bank] ? inject_flip[CodeW-1:0] : '0),
            .read_enable(advance && read_enable_q[residue][part]),
            .read_address(read_word_q[residue][part]),
            .read_data(read_data[residue]),
            .read_corrected(bank_corrected[Bank]),
            .read_uncorrectable(bank_uncorrectable[Bank])
        );
      end else begin : g_word
        logic [PartW-1:0] write_data_q;

        always_ff @(posedge clk) begin
          if (advance) begin
            case (write_select_source_q[residue][part])
              SOURCE_ROW0: write_data_q <= write_posterior[0][First+:Lanes];
              SOURCE_ROW1: write_data_q <= write_posterior[1][First+:Lanes];
              SOURCE_ROW2: write_data_q <= write_posterior[2][First+:Lanes];
              default: write_data_q <= entry_pipe[ENTRY_STEPS][First+:Lanes];
            endcase
          end
        end

        hv_ram_1r1w #(
            .DEPTH(WINDOW_WORDS),
            .WIDTH(PartW)
        ) bank_ram (
            .clk(clk),
            .rst_n(rst_n),
            .write_enable(advance && write_enable_q[residue][part]),
            .write_address(write_word_q[residue][part]),
            .write_data(write_data_q),
            .read_enable(advance && read_enable_q[residue][part]),
            .read_address(read_word_q[residue][part]),
            .read_data(read_data[residue])
        );

        assign bank_corrected[Bank] = 1'b0;
        assign bank_uncorrectable[Bank] = 1'b0;
      end
    end

    // Tap and exit data
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign tap_posterior[row][First+:Lanes] = tap_zero_q[STEP_READ][row][part] ?
          entry_pipe[STEP_READ][First+:Lanes] : read_data[tap_residue_q[STEP_READ][row][part]];
    end

    assign exit_posterior[First+:Lanes] = read_data[exit_residue_q[STEP_READ]];
  end

  // Counted reads of each bank in the report cycle, the one after an advance, for the event and
  // the cover points
  logic [ECC_WINDOW_BANKS-1:0] counted_corrected;
  logic [ECC_WINDOW_BANKS-1:0] counted_uncorrectable;

  if (ECC_EN) begin : g_ecc
    logic report;
    logic tap_claim_q[1:STEP_READ][RESIDUES][PARTS];
    word_t read_word_step_q[RESIDUES][PARTS];
    logic [ECC_WINDOW_BANKS-1:0] tap_read;
    logic [ECC_WINDOW_BANKS-1:0] exit_read;

    // Tap claims and words of the reads until their data is in the read registers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        report <= 1'b0;
        tap_claim_q <= '{default: '0};
      end else begin
        report <= advance;
        if (advance) begin
          for (int residue = 0; residue < RESIDUES; residue++) begin
            for (int part = 0; part < PARTS; part++) begin
              tap_claim_q[1][residue][part] <= |read_bank_row[residue][part];
            end
          end
          for (int step = 2; step <= STEP_READ; step++) begin
            tap_claim_q[step] <= tap_claim_q[step-1];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        read_word_step_q <= read_word_q;
      end
    end

    always_comb begin
      for (int residue = 0; residue < RESIDUES; residue++) begin
        for (int part = 0; part < PARTS; part++) begin
          tap_read[RESIDUES*part+residue] = tap_claim_q[STEP_READ][residue][part];
          exit_read[RESIDUES*part+residue] = exit_live &&
              exit_residue_q[STEP_READ] == RESIDUE_W'(residue);
        end
      end
    end

    // Slot flags
    assign tap_flags.corrected = |(bank_corrected & tap_read);
    assign tap_flags.uncorrectable = |(bank_uncorrectable & tap_read);
    assign exit_flags.corrected = |(bank_corrected & exit_read);
    assign exit_flags.uncorrectable = |(bank_uncorrectable & exit_read);

    assign counted_corrected = report ? bank_corrected & (tap_read | exit_read) : '0;
    assign counted_uncorrectable = report ? bank_uncorrectable & (tap_read | exit_read) : '0;

    // First uncorrectable residue of each part, then the first part
    logic report_corrected_q;
    logic report_uncorrectable_q;
    logic [PARTS-1:0] part_uncorrectable_q;
    residue_t part_residue_q[PARTS];
    word_t part_word_q[PARTS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        report_corrected_q <= 1'b0;
        report_uncorrectable_q <= 1'b0;
        part_uncorrectable_q <= '0;
        part_residue_q <= '{default: '0};
        part_word_q <= '{default: '0};
      end else begin
        report_corrected_q <= |counted_corrected;
        report_uncorrectable_q <= |counted_uncorrectable;
        for (int part = 0; part < PARTS; part++) begin
          part_uncorrectable_q[part] <= |counted_uncorrectable[RESIDUES*part+:RESIDUES];
          part_residue_q[part] <= '0;
          part_word_q[part] <= '0;
          for (int residue = RESIDUES - 1; residue >= 0; residue--) begin
            if (counted_uncorrectable[RESIDUES*part+residue]) begin
              part_residue_q[part] <= RESIDUE_W'(residue);
              part_word_q[part] <= read_word_step_q[residue][part];
            end
          end
        end
      end
    end

    always_comb begin
      report_bank = '0;
      report_word = '0;
      for (int part = PARTS - 1; part >= 0; part--) begin
        if (part_uncorrectable_q[part]) begin
          report_bank = ECC_BANK_W'(RESIDUES * part) | ECC_BANK_W'(part_residue_q[part]);
          report_word = part_word_q[part];
        end
      end
    end

    assign report_corrected = report_corrected_q;
    assign report_uncorrectable = report_uncorrectable_q;

    // Injection: the bank is chosen in the select step and written two advances later
    logic [ECC_WINDOW_BANKS-1:0] frame_write;
    logic [ECC_WINDOW_BANKS-1:0] chosen;
    logic inject_select_q;
    logic inject_write_q;

    always_comb begin
      for (int residue = 0; residue < RESIDUES; residue++) begin
        for (int part = 0; part < PARTS; part++) begin
          frame_write[RESIDUES*part+residue] = |write_bank_row[residue][part] ||
              (write_bank_slot[residue][part] && write_slot_frame);
          chosen[RESIDUES*part+residue] = inject_bank == ECC_BANK_W'(RESIDUES * part + residue);
        end
      end
    end

    assign inject_taken = advance && inject_pending && |(frame_write & chosen);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inject_select_q <= 1'b0;
        inject_write_q  <= 1'b0;
      end else if (advance) begin
        inject_select_q <= inject_taken;
        inject_write_q  <= inject_select_q;
      end
    end

    assign bank_flip = inject_write_q ? chosen : '0;

    // The widest bank takes fewer bits than an injection can name
    logic unused_flip;

    assign unused_flip = ^inject_flip;
    assign inject_written = advance && inject_write_q;
  end else begin : g_plain
    logic unused_ecc;

    assign unused_ecc = ^{
            exit_live,
            write_slot_frame,
            inject_pending,
            inject_bank,
            inject_flip,
            bank_corrected,
            bank_uncorrectable,
            bank_flip,
            counted_corrected,
            counted_uncorrectable
        };
    assign tap_flags = '0;
    assign exit_flags = '0;
    assign counted_corrected = '0;
    assign counted_uncorrectable = '0;
    assign report_corrected = 1'b0;
    assign report_uncorrectable = 1'b0;
    assign report_bank = '0;
    assign report_word = '0;
    assign bank_flip = '0;
    assign inject_taken = 1'b0;
    assign inject_written = 1'b0;
  end

endmodule
