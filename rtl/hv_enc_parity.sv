// Parity columns of each slot from its information and the symbol history.
// Row i sets parity column p_i, and every other column k feeds it from slot t - e(i,k), which is
// the slot itself where e(i,k) = 0 and otherwise at least 12 slots back. Each row keeps its own copy
// of the history, split into parts whose lanes belong to one column whatever K, so every tap reads
// its column's slot at its own address. The tap step rotates the columns into check order and
// folds them over the row, and the fold step rotates each row's result back into its parity column.
// An absent entry still reads its history, but its tap is cleared where the tap flags are
// registered, so its column adds nothing to the row whatever its rotation field holds.
module hv_enc_parity
  import hv_pkg::*;
  import hv_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slots from the walk
    input  logic                         slot_valid,
    output logic                         slot_ready,
    input  logic      [SLOT_SYMBOLS-1:0] slot_info,
    input  logic      [SLOT_INDEX_W-1:0] slot_index,
    input  logic                         slot_last,
    input  logic      [       TAG_W-1:0] slot_tag,
    input  enc_code_t                    slot_code,

    // Coded slots
    output logic                    coded_valid,
    input  logic                    coded_ready,
    output logic [SLOT_SYMBOLS-1:0] coded_data,
    output logic                    coded_last,
    output logic [       TAG_W-1:0] coded_tag
);

  // Flow
  logic tap_valid_q;
  logic fold_valid_q;
  logic tap_ready;
  logic fold_ready;
  logic load_tap;
  logic load_fold;
  logic coded_fire;

  assign fold_ready = !fold_valid_q || coded_ready;
  assign tap_ready  = !tap_valid_q || fold_ready;
  assign slot_ready = tap_ready;
  assign load_tap   = slot_valid && tap_ready;
  assign load_fold  = tap_valid_q && fold_ready;
  assign coded_fire = fold_valid_q && coded_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_q  <= 1'b0;
      fold_valid_q <= 1'b0;
    end else begin
      if (tap_ready) begin
        tap_valid_q <= slot_valid;
      end
      if (fold_ready) begin
        fold_valid_q <= tap_valid_q;
      end
    end
  end

  // Delay of each part's column, and whether its tap is the slot itself, a history read or zero
  // because it lies before the frame
  logic [ROWS-1:0][PARTS-1:0][DELAY_W-1:0] part_delay;
  logic [ROWS-1:0][PARTS-1:0] part_present;
  logic [ROWS-1:0][PARTS-1:0] use_current;
  logic [ROWS-1:0][PARTS-1:0] use_history;

  for (genvar row = 0; row < ROWS; row++) begin : g_row_delay
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      logic [KSELS-1:0][DELAY_W-1:0] delay_of;
      logic [KSELS-1:0] present_of;

      for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
        localparam int unsigned Column = column_of(part_first(part), ksel_e'(kind));

        assign delay_of[kind]   = slot_code.delay[row][Column];
        assign present_of[kind] = entry_present(slot_code.rotation[row][Column]);
      end

      assign part_delay[row][part] = delay_of[slot_code.ksel];
      assign part_present[row][part] = present_of[slot_code.ksel];
      assign use_current[row][part] = part_delay[row][part] == '0;
      assign use_history[row][part] = part_delay[row][part] != '0
          && slot_index >= SLOT_INDEX_W'(part_delay[row][part]);
    end
  end

  // Tap step registers
  logic [SLOT_SYMBOLS-1:0] tap_info_q;
  logic [HISTORY_ADDR_W-1:0] tap_address_q;
  logic tap_last_q;
  logic [TAG_W-1:0] tap_tag_q;
  ksel_e tap_ksel_q;
  rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] tap_rotation_q;
  logic [ROWS-1:0][PARTS-1:0] tap_current_q;
  logic [ROWS-1:0][PARTS-1:0] tap_history_q;

  always_ff @(posedge clk) begin
    if (load_tap) begin
      tap_info_q <= slot_info;
      tap_address_q <= HISTORY_ADDR_W'(slot_index);
      tap_last_q <= slot_last;
      tap_tag_q <= slot_tag;
      tap_ksel_q <= slot_code.ksel;
      tap_rotation_q <= slot_code.rotation;
      tap_current_q <= use_current & part_present;
      tap_history_q <= use_history & part_present;
    end
  end

  // Fold step registers
  logic [ROWS-1:0][MAX_DELTA-1:0] fold_q;
  rotation_t [ROWS-1:0] fold_rotation_q;
  logic [SLOT_SYMBOLS-1:0] fold_info_q;
  logic [HISTORY_ADDR_W-1:0] fold_address_q;
  logic fold_last_q;
  logic [TAG_W-1:0] fold_tag_q;
  ksel_e fold_ksel_q;

  // History, one copy per row, written with every coded slot at its frame index
  logic [SLOT_SYMBOLS-1:0] coded;
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] taps;

  for (genvar row = 0; row < ROWS; row++) begin : g_history_row
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned First = part_first(part);
      localparam int unsigned Lanes = part_lanes(part);

      logic [Lanes-1:0] read_data;

      hv_ram_1r1w #(
          .DEPTH(HISTORY_DEPTH),
          .WIDTH(Lanes)
      ) history (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (coded_fire),
          .write_address(fold_address_q),
          .write_data   (coded[First+:Lanes]),
          .read_enable  (load_tap && use_history[row][part]),
          .read_address (HISTORY_ADDR_W'(slot_index) - part_delay[row][part][HISTORY_ADDR_W-1:0]),
          .read_data    (read_data)
      );

      assign taps[row][First+:Lanes] = tap_current_q[row][part] ? tap_info_q[First+:Lanes]
          : tap_history_q[row][part] ? read_data : '0;
    end
  end

  // Columns into check order, then the XOR over each row's columns for every K
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] check_order;
  logic [KSELS-1:0][ROWS-1:0][MAX_DELTA-1:0] fold_of;
  logic [KSELS-1:0][ROWS-1:0][ROT_W-1:0] parity_rotation_of;

  for (genvar row = 0; row < ROWS; row++) begin : g_rotate
    hv_shift_net #(
        .WIDTH  (1),
        .INVERSE(1'b0)
    ) forward (
        .ksel     (tap_ksel_q),
        .rotation (tap_rotation_q[row]),
        .lanes_in (taps[row]),
        .lanes_out(check_order[row])
    );
  end

  for (genvar kind = 0; kind < KSELS; kind++) begin : g_fold_kind
    if (ksel_supported(ksel_e'(kind))) begin : g_supported
      localparam int unsigned Delta = delta_of(ksel_e'(kind));
      localparam int unsigned Columns = columns_of(ksel_e'(kind));

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        localparam int unsigned Parity = parity_column(ksel_e'(kind), row);

        for (genvar lane = 0; lane < MAX_DELTA; lane++) begin : g_lane
          if (lane < Delta) begin : g_used
            logic [Columns-1:0] edges;

            for (genvar column = 0; column < Columns; column++) begin : g_column
              assign edges[column] = check_order[row][column*Delta+lane];
            end

            assign fold_of[kind][row][lane] = ^edges;
          end else begin : g_unused
            assign fold_of[kind][row][lane] = 1'b0;
          end
        end

        assign parity_rotation_of[kind][row] = tap_rotation_q[row][Parity];
      end
    end else begin : g_unsupported
      assign fold_of[kind] = '0;
      assign parity_rotation_of[kind] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_fold) begin
      fold_q <= fold_of[tap_ksel_q];
      fold_rotation_q <= parity_rotation_of[tap_ksel_q];
      fold_info_q <= tap_info_q;
      fold_address_q <= tap_address_q;
      fold_last_q <= tap_last_q;
      fold_tag_q <= tap_tag_q;
      fold_ksel_q <= tap_ksel_q;
    end
  end

  // Each row's fold back into natural order in its parity column
  logic [KSELS-1:0][SLOT_SYMBOLS-1:0] parity_of;

  for (genvar kind = 0; kind < KSELS; kind++) begin : g_place_kind
    if (ksel_supported(ksel_e'(kind))) begin : g_supported
      localparam int unsigned Delta = delta_of(ksel_e'(kind));

      // Split so that a coverage build does not see one variable feeding itself
      logic [ROWS-1:0][ROT_W:0][Delta-1:0] barrel  /* verilator split_var */;

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign barrel[row][0] = fold_q[row][Delta-1:0];

        for (genvar step = 0; step < ROT_W; step++) begin : g_step
          for (genvar lane = 0; lane < Delta; lane++) begin : g_lane
            localparam int unsigned Source = (lane + Delta - (1 << step) % Delta) % Delta;

            assign barrel[row][step+1][lane] = fold_rotation_q[row][step]
                ? barrel[row][step][Source] : barrel[row][step][lane];
          end
        end
      end

      for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_symbol
        localparam int unsigned Column = symbol / Delta;
        localparam int unsigned Lane = symbol % Delta;

        if (Column == parity_column(ksel_e'(kind), 0)) begin : g_row0
          assign parity_of[kind][symbol] = barrel[0][ROT_W][Lane];
        end else if (Column == parity_column(ksel_e'(kind), 1)) begin : g_row1
          assign parity_of[kind][symbol] = barrel[1][ROT_W][Lane];
        end else if (Column == parity_column(ksel_e'(kind), 2)) begin : g_row2
          assign parity_of[kind][symbol] = barrel[2][ROT_W][Lane];
        end else begin : g_information
          assign parity_of[kind][symbol] = 1'b0;
        end
      end
    end else begin : g_unsupported
      assign parity_of[kind] = '0;
    end
  end

  assign coded = fold_info_q | parity_of[fold_ksel_q];

  assign coded_valid = fold_valid_q;
  assign coded_data = coded;
  assign coded_last = fold_last_q;
  assign coded_tag = fold_tag_q;

endmodule
