// Decoder advance of one instance, handed to the testbench through DPI-C
module tb_bond_advance_tap (
    input logic advance
);
  import "DPI-C" function int tb_bond_advance_lane(input string scope);
  import "DPI-C" function void tb_bond_advance_put(
    input int lane,
    input bit value
  );

  int lane;

  initial begin
    lane = tb_bond_advance_lane($sformatf("%m"));
    if (lane < 0) $fatal(1, "advance tap in %m, which is no lane of tb_bond_top.dut");
    tb_bond_advance_put(lane, advance);
  end

  always @(advance) tb_bond_advance_put(lane, advance);
endmodule

// A hierarchical block shows Verilator nothing but its ports
bind hv_fec_top tb_bond_advance_tap advance_tap (.advance(advance));
