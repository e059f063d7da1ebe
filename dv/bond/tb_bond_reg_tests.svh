// Register, ECC, lockstep, reset and output stall tests of the bonded block
class tb_bond_reg_tests extends tb_bond_tests;
  function new(virtual tb_fec_if lane0, virtual tb_fec_if lane1, virtual tb_bond_if bond);
    super.new(lane0, lane1, bond);
  endfunction

  virtual task run_more(string test, output bit known);
    known = 1'b0;
  endtask
endclass
