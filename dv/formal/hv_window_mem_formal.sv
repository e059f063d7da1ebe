// Formal harness of hv_window_mem: the window traffic of a skipped or empty slot, with slots and
// frames entering as hv_stage sends them
//
// Every register of the window and of this harness moves only with advance, so a cycle without one
// repeats the state before it. The harness therefore advances in every cycle after reset, which
// lets k-induction see whole pipelines.
module hv_window_mem_formal
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    // The window's reads and writes (0) or the data written (1), and the parts whose banks the
    // reads and writes are checked for; each is a proof of its own, which keeps the solver fast
    parameter bit DATA = 1'b0,
    parameter int unsigned FIRST_PART = 0,
    parameter int unsigned PART_COUNT = PARTS
) (
    input logic clk,
    input logic rst_n,
    // Entering slot: a frame slot or an empty slot
    input logic slot_valid,
    // A frame slot starts a new frame, skipped or not, with one of two profiles
    input logic start,
    input logic start_skipped,
    input logic start_profile,
    input posterior_slot_t posterior,
    // Marks the entering slot to track, when it is empty or skipped
    input logic track,
    // Profiles, taken in the first cycle only
    input ksel_e [1:0] any_ksel,
    input delay_t [1:0][ROWS-1:0][MAX_COLUMNS-1:0] any_delay
);

  // Ages of the tracked slot, in advances after it was sampled into step 0. Its exit word is read
  // in the advance that ends READ_AGE and written in the one that ends WRITE_AGE, and the next
  // slot at its address is written in the one that ends WINDOW + WRITE_AGE.
  localparam int unsigned READ_AGE = 1;
  localparam int unsigned WRITE_AGE = STEP_WRITE - 1;
  localparam int unsigned LAST_AGE = WINDOW + WRITE_AGE - 1;
  localparam int unsigned AGE_W = $clog2(LAST_AGE + 1);
  localparam int unsigned INDEX_W = $clog2(MAX_MEMORY + 2);
  localparam int unsigned INDEX_LIMIT = MAX_MEMORY + 1;
  localparam int unsigned PIPE = STEP_WRITE_TAPS;
  // The window's write source of the entering slot, SOURCE_ENTRY of its source_e
  localparam int unsigned ENTRY_SOURCE = 3;

  typedef logic [ROWS-1:0][MAX_COLUMNS-1:0] taps_t;
  typedef logic [WINDOW_ADDR_W+1:0] sum_t;

  // A sum of addresses and ages below 3 * WINDOW taken modulo WINDOW, without a divider
  function automatic slot_address_t wrap(sum_t sum);
    sum_t reduced = sum >= sum_t'(2 * WINDOW) ? sum - sum_t'(2 * WINDOW) :
        sum >= sum_t'(WINDOW) ? sum - sum_t'(WINDOW) : sum;
    return reduced[WINDOW_ADDR_W-1:0];
  endfunction

  // Start in reset, then advance in every cycle
  logic started_q = 1'b0;
  logic advance;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  assign advance = rst_n;

  // Two profiles of supported degrees, with delays within the build's memory that keep the banking
  // rule (rule 4), as a commit makes sure
  ksel_e [1:0] profile_ksel;
  delay_t [1:0][ROWS-1:0][MAX_COLUMNS-1:0] profile_delay;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      profile_ksel  <= any_ksel;
      profile_delay <= any_delay;
    end
  end

  for (genvar choice = 0; choice < 2; choice++) begin : g_profile
    always_comb begin
      assume (ksel_supported(profile_ksel[choice]));
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < MAX_COLUMNS; column++) begin
          assume (32'(profile_delay[choice][row][column]) <= MAX_MEMORY);
        end
      end
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        if (column < columns_of(profile_ksel[choice])) begin
          for (int row = 0; row < ROWS; row++) begin
            assume (profile_delay[choice][row][column] == '0 ||
                profile_delay[choice][row][column][RESIDUE_W-1:0] != '0);
            for (int other = row + 1; other < ROWS; other++) begin
              assume (profile_delay[choice][row][column][RESIDUE_W-1:0] !=
                  profile_delay[choice][other][column][RESIDUE_W-1:0]);
            end
          end
        end
      end
    end
  end

  // Frames: an empty slot closes the open frame, and a frame slot continues it or starts a new one.
  // The index saturates past the largest delay, where every tap is inside the frame.
  logic open_q;
  logic frame_skipped_q;
  logic frame_profile_q;
  logic [INDEX_W-1:0] index_q;
  logic first;
  logic entry_skipped;
  logic entry_profile;
  logic [INDEX_W-1:0] entry_index;

  assign first = slot_valid && (start || !open_q);
  assign entry_skipped = slot_valid && (first ? start_skipped : frame_skipped_q);
  assign entry_profile = first ? start_profile : frame_profile_q;
  assign entry_index = first ? '0 : index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      frame_skipped_q <= 1'b0;
      frame_profile_q <= 1'b0;
      index_q <= '0;
    end else if (advance) begin
      open_q <= slot_valid;
      frame_skipped_q <= entry_skipped;
      frame_profile_q <= entry_profile;
      index_q <= entry_index == INDEX_W'(INDEX_LIMIT) ? entry_index : entry_index + 1'b1;
    end
  end

  // Steps 0 to STEP_WRITE_TAPS, step 0 registered at the stage input like hv_stage's
  logic occupied_q[PIPE+1];
  logic valid_q[PIPE+1];
  logic profile_q[PIPE+1];
  logic [INDEX_W-1:0] step_index_q[PIPE+1];
  taps_t read_in_frame;
  taps_t in_frame_q[1:PIPE];
  logic skipped_q;
  posterior_slot_t entering_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= '{default: '0};
      valid_q <= '{default: '0};
      profile_q <= '{default: '0};
      step_index_q <= '{default: '0};
      in_frame_q <= '{default: '0};
      skipped_q <= 1'b0;
    end else if (advance) begin
      occupied_q[0] <= 1'b1;
      valid_q[0] <= slot_valid;
      profile_q[0] <= entry_profile;
      step_index_q[0] <= entry_index;
      skipped_q <= entry_skipped;
      for (int step = 1; step <= PIPE; step++) begin
        occupied_q[step] <= occupied_q[step-1];
        valid_q[step] <= valid_q[step-1];
        profile_q[step] <= profile_q[step-1];
        step_index_q[step] <= step_index_q[step-1];
      end
      in_frame_q[1] <= read_in_frame;
      for (int step = 2; step <= PIPE; step++) begin
        in_frame_q[step] <= in_frame_q[step-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) entering_q <= posterior;
  end

  // Taps inside the frame; a skipped slot has none
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        read_in_frame[row][column] = valid_q[0] && !skipped_q &&
            step_index_q[0] >= INDEX_W'(profile_delay[profile_q[0]][row][column]);
      end
    end
  end

  // Window, without ECC, on banks whose read data is free
  slot_address_t entry_address;
  posterior_slot_t [ROWS-1:0] tap_posterior;
  posterior_slot_t exit_posterior;
  ecc_flags_t tap_flags;
  ecc_flags_t exit_flags;
  logic report_corrected;
  logic report_uncorrectable;
  logic [ECC_BANK_W-1:0] report_bank;
  word_t report_word;
  logic inject_taken;
  logic inject_written;

  (* anyseq *) posterior_slot_t [ROWS-1:0] any_update;

  hv_window_mem #(
      .ECC_EN(1'b0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .entry_posterior(entering_q),
      .entry_address(entry_address),
      .read_slot_valid(occupied_q[0]),
      .read_ksel(profile_ksel[profile_q[0]]),
      .read_delay(profile_delay[profile_q[0]]),
      .read_in_frame(read_in_frame),
      .tap_posterior(tap_posterior),
      .exit_posterior(exit_posterior),
      .write_slot_valid(occupied_q[PIPE]),
      .write_slot_frame(valid_q[PIPE]),
      .write_ksel(profile_ksel[profile_q[PIPE]]),
      .write_delay(profile_delay[profile_q[PIPE]]),
      .write_in_frame(in_frame_q[PIPE]),
      .write_posterior(any_update),
      .exit_live(1'b0),
      .tap_flags(tap_flags),
      .exit_flags(exit_flags),
      .report_corrected(report_corrected),
      .report_uncorrectable(report_uncorrectable),
      .report_bank(report_bank),
      .report_word(report_word),
      .inject_pending(1'b0),
      .inject_bank('0),
      .inject_flip('0),
      .inject_taken(inject_taken),
      .inject_written(inject_written)
  );

  // Tracked slot: its age, address and entering posterior
  logic tracked_q;
  logic [AGE_W-1:0] age_q;
  slot_address_t tracked_address_q;
  posterior_slot_t tracked_posterior_q;
  slot_address_t tracked_address;
  residue_t tracked_residue;
  word_t tracked_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      age_q <= '0;
    end else if (advance) begin
      if (!tracked_q && track && (!slot_valid || entry_skipped)) begin
        tracked_q <= 1'b1;
        age_q <= '0;
      end else if (tracked_q && age_q == AGE_W'(LAST_AGE)) begin
        tracked_q <= 1'b0;
        age_q <= '0;
      end else if (tracked_q) begin
        age_q <= age_q + 1'b1;
      end
      if (tracked_q && age_q == '0) begin
        tracked_address_q   <= entry_address;
        tracked_posterior_q <= entering_q;
      end
    end
  end

  assign tracked_address = age_q == '0 ? entry_address : tracked_address_q;
  assign tracked_residue = tracked_address[RESIDUE_W-1:0];
  assign tracked_word = tracked_address[WINDOW_ADDR_W-1:RESIDUE_W];

  // Invariants that make the proof inductive: the address counters follow the age, and every tap
  // inside a frame reaches back no further than the frame's first slot. A slot whose frame started
  // at or before the tracked one is in the tracked slot's frame, which is skipped.
  always_comb begin
    if (rst_n) begin
      entry_follows_age :
      assert (!tracked_q || age_q == '0 || entry_address == wrap(
          sum_t'(tracked_address_q) + sum_t'(age_q)
      ));
      age_in_range : assert (32'(age_q) <= LAST_AGE);
      index_in_range : assert (32'(index_q) <= INDEX_LIMIT);
      entry_in_window : assert (32'(entry_address) < WINDOW);
      tracked_in_window : assert (32'(tracked_address) < WINDOW);
      writeback_behind_entry :
      assert (dut.writeback_address == wrap(sum_t'(entry_address) + sum_t'(WINDOW - PIPE)));
      open_frame_reach :
      assert (!tracked_q || !open_q || 32'(index_q) <= 32'(age_q) || frame_skipped_q);
      skipped_in_frame : assert (!skipped_q || valid_q[0]);
    end
  end

  for (genvar step = 0; step <= PIPE; step++) begin : g_step
    taps_t in_frame;
    taps_t reachable;

    if (step == 0) begin : g_read
      assign in_frame = read_in_frame;
    end else begin : g_pipe
      assign in_frame = in_frame_q[step];
    end

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < MAX_COLUMNS; column++) begin
          reachable[row][column] =
              step_index_q[step] >= INDEX_W'(profile_delay[profile_q[step]][row][column]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        in_frame_of_valid : assert (in_frame == '0 || valid_q[step] && occupied_q[step]);
        tracked_occupied : assert (!tracked_q || 32'(age_q) < step || occupied_q[step]);
        frame_reach :
        assert (!tracked_q || 32'(age_q) < step || 32'(step_index_q[step]) < 32'(age_q) - step ||
            in_frame == '0);
        tap_delay : assert ((in_frame & ~reachable) == '0);
      end
    end
  end

  // The tracked slot's data until its write
  for (genvar step = 1; step <= STEP_WRITE - 2; step++) begin : g_entry
    always_comb begin
      if (DATA && rst_n && tracked_q && 32'(age_q) == step) begin
        entry_data_kept : assert (dut.entry_pipe[step] == tracked_posterior_q);
      end
    end
  end

  // Properties, bank by bank
  for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_residue
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned First = part_first(part);
      localparam int unsigned Lanes = part_lanes(part);

      logic own;
      logic word_selected;
      logic word_written;

      assign own = tracked_q && tracked_residue == RESIDUE_W'(residue);
      assign word_selected = dut.write_select_enable_q[residue][part] &&
          dut.write_select_word_q[residue][part] == tracked_word;
      assign word_written = dut.write_enable_q[residue][part] &&
          dut.write_word_q[residue][part] == tracked_word;

      always_comb begin
        if (!DATA && part >= FIRST_PART && part < FIRST_PART + PART_COUNT && rst_n && tracked_q)
        begin
          // Only the exit read of its own word
          if (age_q == AGE_W'(READ_AGE)) begin
            only_exit_read :
            assert (dut.read_enable_q[residue][part] == own &&
                (!own || dut.read_word_q[residue][part] == tracked_word));
          end

          // Selected and then written once, and no other bank in that advance
          if (age_q == AGE_W'(WRITE_AGE - 1)) begin
            only_own_select :
            assert (dut.write_select_enable_q[residue][part] == own && (!own || word_selected));
          end else if (age_q != AGE_W'(LAST_AGE)) begin
            selected_once : assert (!own || !word_selected);
          end
          if (age_q == AGE_W'(WRITE_AGE)) begin
            only_own_write :
            assert (dut.write_enable_q[residue][part] == own && (!own || word_written));
          end else if (age_q != '0) begin
            written_once : assert (!own || !word_written);
          end
        end

        // The entry line, and the slot's posterior in the write
        if (DATA && rst_n && tracked_q) begin
          if (age_q == AGE_W'(WRITE_AGE - 1)) begin
            selected_from_entry :
            assert (!own || 32'(dut.write_select_source_q[residue][part]) == ENTRY_SOURCE);
          end
          if (age_q == AGE_W'(WRITE_AGE)) begin
            written_unchanged :
            assert (!own || dut.g_part[part].g_residue[residue].g_word.write_data_q ==
                tracked_posterior_q[First+:Lanes]);
          end
        end
      end
    end
  end

endmodule
