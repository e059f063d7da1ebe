// Counted ECC reads of every stage by memory and window word width, and two injection cases
module tb_ecc_cover
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic inject_arm,

    // Counted reads of one advance, in the cycle after it
    input logic [ECC_WINDOW_BANKS-1:0] window_corrected,
    input logic [ECC_WINDOW_BANKS-1:0] window_uncorrectable,
    input logic [RECORD_CODEWORDS-1:0] record_corrected,
    input logic [RECORD_CODEWORDS-1:0] record_uncorrectable,
    input logic control_corrected,
    input logic control_uncorrectable,

    // Injections as they are taken, with the slots that take them
    input logic window_inject_taken,
    input logic record_inject_taken,
    input logic [ECC_BANK_W-1:0] inject_bank,
    input logic window_entry_write[RESIDUES][PARTS],
    input logic write_last,
    input logic check_last
);

  localparam int unsigned WIDTHS = 3;

  typedef logic [ECC_WINDOW_BANKS-1:0] bank_mask_t;

  // Banks whose words hold 16, 32 or 48 data bits
  function automatic bank_mask_t width_banks(int unsigned width);
    bank_mask_t mask = '0;
    for (int unsigned bank = 0; bank < ECC_WINDOW_BANKS; bank++) begin
      mask[bank] = part_lanes(bank / RESIDUES) * POST_W == width;
    end
    return mask;
  endfunction

  localparam bank_mask_t WIDTH_BANKS[WIDTHS] = '{width_banks(16), width_banks(32), width_banks(48)};

  typedef enum int unsigned {
    CORRECTED_WINDOW16,
    CORRECTED_WINDOW32,
    CORRECTED_WINDOW48,
    CORRECTED_RECORD,
    CORRECTED_CONTROL,
    UNCORRECTABLE_WINDOW16,
    UNCORRECTABLE_WINDOW32,
    UNCORRECTABLE_WINDOW48,
    UNCORRECTABLE_RECORD,
    UNCORRECTABLE_CONTROL,
    INJECT_STALLED,
    INJECT_LAST_SLOT,
    POINTS
  } point_e;

  localparam string NAMES[POINTS] = '{
      "ecc_corrected_window16",
      "ecc_corrected_window32",
      "ecc_corrected_window48",
      "ecc_corrected_record",
      "ecc_corrected_control",
      "ecc_uncorrectable_window16",
      "ecc_uncorrectable_window32",
      "ecc_uncorrectable_window48",
      "ecc_uncorrectable_record",
      "ecc_uncorrectable_control",
      "ecc_inject_stalled",
      "ecc_inject_last_slot"
  };

  logic [POINTS-1:0] hit;
  int unsigned inject_index;
  logic window_entry_taken;

  assign inject_index = 32'(inject_bank);
  assign window_entry_taken = inject_index < ECC_WINDOW_BANKS &&
      window_entry_write[inject_index%RESIDUES][inject_index/RESIDUES];

  always_comb begin
    for (int width = 0; width < WIDTHS; width++) begin
      hit[CORRECTED_WINDOW16+width] = |(window_corrected & WIDTH_BANKS[width]);
      hit[UNCORRECTABLE_WINDOW16+width] = |(window_uncorrectable & WIDTH_BANKS[width]);
    end
    hit[CORRECTED_RECORD] = |record_corrected;
    hit[CORRECTED_CONTROL] = control_corrected;
    hit[UNCORRECTABLE_RECORD] = |record_uncorrectable;
    hit[UNCORRECTABLE_CONTROL] = control_uncorrectable;
    hit[INJECT_STALLED] = inject_arm && !advance;
    hit[INJECT_LAST_SLOT] = (record_inject_taken && check_last) ||
        (window_inject_taken && window_entry_taken && write_last);
    if (!ECC_EN) hit = '0;
  end

  // Reported in the log, because Verilator cannot write the coverage of the hierarchical model
  logic [POINTS-1:0] reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported <= '0;
    end else begin
      for (int point = 0; point < POINTS; point++) begin
        if (hit[point] && !reported[point]) begin
          reported[point] <= 1'b1;
          $display("cover %s 1", NAMES[point]);
        end
      end
    end
  end

endmodule

// A stage netlist keeps the module's name but none of the signals watched here
`ifndef HV_NETLIST
bind hv_stage tb_ecc_cover #(
    .ECC_EN(ECC_EN)
) ecc_cover (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .inject_arm(inject_arm),
    .window_corrected(window.counted_corrected),
    .window_uncorrectable(window.counted_uncorrectable),
    .record_corrected(record_found.record_corrected),
    .record_uncorrectable(record_found.record_uncorrectable),
    .control_corrected(record_found.control_corrected),
    .control_uncorrectable(record_found.control_uncorrectable),
    .window_inject_taken(injection.window_taken),
    .record_inject_taken(injection.record_taken),
    .inject_bank(injection.bank),
    .window_entry_write(window.write_bank_slot),
    .write_last(step_q[STEP_WRITE_TAPS].tag.last),
    .check_last(step_q[STEP_CHECK].tag.last)
);
`endif
