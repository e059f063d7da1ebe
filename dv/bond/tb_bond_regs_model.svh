// Expected shell registers
class tb_bond_regs_model;
  function new();
  endfunction

  function void reset();
  endfunction

  function void pair_done(tb_bond_pair pair);
  endfunction
endclass
