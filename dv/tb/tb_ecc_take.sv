// Slots whose writes take an injection, and the slots standing at two write steps in a stop
module tb_ecc_take
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic window_taken,
    input logic record_taken,
    input logic [ECC_BANK_W-1:0] inject_bank,
    input logic window_entry_write[RESIDUES][PARTS],
    input slot_tag_t check_tag,
    input slot_tag_t write_tag
);

  // The stage is a hierarchical block of its own in the top-level model, which the test cannot
  // reach by name, so the reports go to the testbench's C++ side
  import "DPI-C" function void tb_ecc_take_add(
    input int window,
    input int entry,
    input int valid,
    input int last,
    input int index
  );
  import "DPI-C" function void tb_ecc_stop_add(
    input int check_valid,
    input int check_last,
    input int check_index,
    input int write_valid,
    input int write_last,
    input int write_index,
    input int banks,
    input bit [ECC_WINDOW_BANKS-1:0] claimed
  );

  // Banks that the slot at the entry write step writes in its advance, shown while it stands there
  logic [ECC_WINDOW_BANKS-1:0] claimed;
  int unsigned inject_index;
  logic entry_taken;
  logic taken;
  logic taken_q;
  logic advance_q;
  slot_tag_t taken_tag;

  always_comb begin
    for (int unsigned bank = 0; bank < ECC_WINDOW_BANKS; bank++) begin
      claimed[bank] = window_entry_write[bank%RESIDUES][bank/RESIDUES];
    end
  end

  assign inject_index = 32'(inject_bank);
  assign entry_taken = window_taken && inject_index < ECC_WINDOW_BANKS && claimed[inject_index];
  assign taken = window_taken || record_taken;
  assign taken_tag = record_taken ? check_tag : write_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q   <= 1'b0;
      advance_q <= 1'b0;
    end else begin
      taken_q   <= taken;
      advance_q <= advance;

      if (taken && !taken_q) begin
        tb_ecc_take_add(int'(window_taken), int'(entry_taken), int'(taken_tag.valid),
                        int'(taken_tag.last), int'(taken_tag.index));
      end

      // First cycle of a stop with a frame slot at the check step or the entry write step
      if (advance_q && !advance && (check_tag.valid || write_tag.valid)) begin
        tb_ecc_stop_add(int'(check_tag.valid), int'(check_tag.last), int'(check_tag.index),
                        int'(write_tag.valid), int'(write_tag.last), int'(write_tag.index),
                        ECC_WINDOW_BANKS, claimed);
      end
    end
  end

endmodule

// A stage netlist keeps the module's name but none of the signals watched here
`ifndef HV_NETLIST
bind hv_stage tb_ecc_take ecc_take (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .window_taken(injection.window_taken),
    .record_taken(injection.record_taken),
    .inject_bank(injection.bank),
    .window_entry_write(window.write_bank_slot),
    .check_tag(step_q[STEP_CHECK].tag),
    .write_tag(step_q[STEP_WRITE_TAPS].tag)
);
`endif
