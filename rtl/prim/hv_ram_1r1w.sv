// One-read one-write RAM with registered read data.
// Arrays of up to FLOP_ARRAY_MAX_BITS are flops. Larger ones are tiled from the ASAP7 1R1W register
// file that needs the least area, banked in depth and sliced in width. The output is held in our own
// register between reads because the macros leave theirs undefined. A read of the address being
// written returns the old word, but the macros do not document that case, so an instance must set
// SAME_ADDRESS_OK to rely on it and the bound checker refuses it otherwise.
module hv_ram_1r1w
  import hv_prim_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 8,
    // Lets the bound checker accept a read and a write of one address in one cycle
    parameter bit SAME_ADDRESS_OK = 1'b0,
    // Width that the chosen macro must have, for callers that lay codewords on its columns; 0 for any
    parameter int unsigned MACRO_COLUMN_W = 0,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // Macro choice by area (um^2, rounded from the LEF outlines)
  function automatic int unsigned tiled_area(int unsigned macro_depth, int unsigned macro_width,
                                             int unsigned macro_area);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width) *
        macro_area;
  endfunction

  localparam int unsigned AREA_32X46 = tiled_area(32, 46, 102);
  localparam int unsigned AREA_64X64 = tiled_area(64, 64, 234);
  localparam int unsigned AREA_128X64 = tiled_area(128, 64, 281);
  localparam int unsigned MACRO_DEPTH =
      (AREA_128X64 <= AREA_64X64 && AREA_128X64 <= AREA_32X46) ? 128 :
      (AREA_64X64 <= AREA_32X46) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = MACRO_DEPTH == 32 ? 46 : 64;

  if (DEPTH * WIDTH <= FLOP_ARRAY_MAX_BITS) begin : g_flops

    localparam int unsigned ROWS = 2 ** ADDRESS_WIDTH;

    logic [WIDTH-1:0] storage [DEPTH];
    logic [WIDTH-1:0] row_data[ ROWS];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
    end

    // Addresses past DEPTH read zero, so the read select is defined for every address value
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (row < DEPTH) begin : g_stored
        assign row_data[row] = storage[row];
      end else begin : g_empty
        assign row_data[row] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= row_data[read_address];
      end
    end

    logic unused_rst_n;
    assign unused_rst_n = rst_n;

  end else begin : g_macros

    localparam int unsigned ROW_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned BANK_WIDTH = BANKS > 1 ? $clog2(BANKS) : 1;
    localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_WIDTH = SLICES * MACRO_WIDTH;
    localparam int unsigned INDEX_WIDTH = ROW_WIDTH + BANK_WIDTH;

    if (MACRO_COLUMN_W != 0 && (MACRO_WIDTH != MACRO_COLUMN_W || WIDTH % MACRO_COLUMN_W != 0))
    begin : g_column_check
      $error(
          "hv_ram_1r1w: %0d x %0d bits takes macros %0d bits wide, not %0d",
          DEPTH,
          WIDTH,
          MACRO_WIDTH,
          MACRO_COLUMN_W
      );
    end

    // Address split
    logic [ INDEX_WIDTH-1:0] write_index;
    logic [ INDEX_WIDTH-1:0] read_index;
    logic [PADDED_WIDTH-1:0] padded_write_data;

    always_comb begin
      write_index = '0;
      write_index[ADDRESS_WIDTH-1:0] = write_address;
      read_index = '0;
      read_index[ADDRESS_WIDTH-1:0] = read_address;
      padded_write_data = '0;
      padded_write_data[WIDTH-1:0] = write_data;
    end

    // Tiles
    logic [BANKS-1:0] bank_write;
    logic [BANKS-1:0] bank_read;
    logic [PADDED_WIDTH-1:0] bank_read_data[BANKS];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_write[bank] = write_enable && write_index[INDEX_WIDTH-1:ROW_WIDTH] == BANK_WIDTH'(bank);
      assign bank_read[bank]  = read_enable && read_index[INDEX_WIDTH-1:ROW_WIDTH] == BANK_WIDTH'(bank);

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 macro (
              .rclk     (clk),
              .ren_in   (bank_read[bank]),
              .raddr_in (read_index[ROW_WIDTH-1:0]),
              .rdata_out(bank_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_write[bank]),
              .waddr_in (write_index[ROW_WIDTH-1:0]),
              .wdata_in (padded_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 macro (
              .rclk     (clk),
              .ren_in   (bank_read[bank]),
              .raddr_in (read_index[ROW_WIDTH-1:0]),
              .rdata_out(bank_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_write[bank]),
              .waddr_in (write_index[ROW_WIDTH-1:0]),
              .wdata_in (padded_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 macro (
              .rclk     (clk),
              .ren_in   (bank_read[bank]),
              .raddr_in (read_index[ROW_WIDTH-1:0]),
              .rdata_out(bank_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_write[bank]),
              .waddr_in (write_index[ROW_WIDTH-1:0]),
              .wdata_in (padded_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // Read bank select
    logic [BANKS-1:0] bank_read_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_read_q <= '0;
      end else begin
        bank_read_q <= bank_read;
      end
    end

    // Output mux and hold
    logic [PADDED_WIDTH-1:0] selected_data;
    logic [WIDTH-1:0] held_data_q;

    always_comb begin
      selected_data = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        selected_data |= bank_read_data[bank] & {PADDED_WIDTH{bank_read_q[bank]}};
      end
    end

    assign read_data = |bank_read_q ? selected_data[WIDTH-1:0] : held_data_q;

    always_ff @(posedge clk) begin
      held_data_q <= read_data;
    end

  end

endmodule
