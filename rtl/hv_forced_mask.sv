// Forced information positions of the slots read by one check slot's taps, in natural order
//
// Information position i of tap slot y is forced when y > forced_slot, or y == forced_slot and
// i >= forced_info. The caller compares each tap's slot with forced_slot; here each symbol picks
// its column's flags and its own information index for the degree in use.
module hv_forced_mask
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input ksel_e ksel,
    input logic [INFO_W-1:0] forced_info,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] past,
    input logic [ROWS-1:0][MAX_COLUMNS-1:0] at,
    output logic [ROWS-1:0][SLOT_SYMBOLS-1:0] forced
);

  localparam column_table_t COLUMN_OF = column_table();
  localparam info_table_t INFO_OF = info_table();

  always_comb begin
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [KSELS-1:0] forced_of;
        for (int kind = 0; kind < KSELS; kind++) begin
          forced_of[kind] = INFO_OF[kind][symbol].info && (past[row][COLUMN_OF[kind][symbol]] ||
              (at[row][COLUMN_OF[kind][symbol]] && INFO_OF[kind][symbol].index >= forced_info));
        end
        forced[row][symbol] = forced_of[ksel];
      end
    end
  end

endmodule
