// Window bank addressing of one check slot's taps
//
// Tap (j, k) with a nonzero delay touches slot a - e(j, k), which sits in the bank of residue
// (a - e) mod 4 at word ((a - e) mod WINDOW) / 4, where a is the window address of the check
// slot. The check slot's own address (exit read, entry write) takes the bank of residue a mod 4.
// A part of the window belongs to one column whatever the degree, so its four banks are shared by
// that column's three taps and the slot stream only.
module hv_window_taps
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input slot_address_t slot_address,
    input logic slot_valid,
    input ksel_e ksel,
    input delay_t [ROWS-1:0][MAX_COLUMNS-1:0] delay,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] in_frame,
    output logic bank_enable[RESIDUES][PARTS],
    output word_t bank_word[RESIDUES][PARTS],
    output logic [ROWS-1:0] bank_row[RESIDUES][PARTS],
    output logic bank_slot[RESIDUES][PARTS],
    output residue_t part_residue[ROWS][PARTS],
    output logic part_zero[ROWS][PARTS],
    output logic part_in_frame[ROWS][PARTS]
);

  localparam int unsigned DIFFERENCE_W = WINDOW_ADDR_W + 1;
  localparam part_column_table_t PART_COLUMN = part_column_table();

  // Tap slot addresses
  slot_address_t tap_address[ROWS][MAX_COLUMNS];

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        logic [DIFFERENCE_W-1:0] difference;
        difference = {1'b0, slot_address} - DIFFERENCE_W'(delay[row][column]);
        tap_address[row][column] = difference[DIFFERENCE_W-1] ?
            difference[WINDOW_ADDR_W-1:0] + slot_address_t'(WINDOW) :
            difference[WINDOW_ADDR_W-1:0];
      end
    end
  end

  // Column of each part
  slot_address_t part_address[ROWS][PARTS];

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int row = 0; row < ROWS; row++) begin
        slot_address_t address_of[KSELS];
        logic [KSELS-1:0] zero_of;
        logic [KSELS-1:0] in_frame_of;
        for (int kind = 0; kind < KSELS; kind++) begin
          address_of[kind] = tap_address[row][PART_COLUMN[kind][part]];
          zero_of[kind] = delay[row][PART_COLUMN[kind][part]] == '0;
          in_frame_of[kind] = in_frame[row][PART_COLUMN[kind][part]];
        end
        part_address[row][part] = address_of[ksel];
        part_residue[row][part] = address_of[ksel][RESIDUE_W-1:0];
        part_zero[row][part] = zero_of[ksel];
        part_in_frame[row][part] = in_frame_of[ksel];
      end
    end
  end

  // Bank claims
  always_comb begin
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int part = 0; part < PARTS; part++) begin
        bank_slot[residue][part] = slot_valid && slot_address[RESIDUE_W-1:0] == RESIDUE_W'(residue);
        bank_word[residue][part] =
            bank_slot[residue][part] ? slot_address[WINDOW_ADDR_W-1:RESIDUE_W] : '0;
        for (int row = 0; row < ROWS; row++) begin
          bank_row[residue][part][row] = part_in_frame[row][part] && !part_zero[row][part] &&
              part_residue[row][part] == RESIDUE_W'(residue);
          if (bank_row[residue][part][row]) begin
            bank_word[residue][part] |= part_address[row][part][WINDOW_ADDR_W-1:RESIDUE_W];
          end
        end
        bank_enable[residue][part] = bank_slot[residue][part] || |bank_row[residue][part];
      end
    end
  end

endmodule
