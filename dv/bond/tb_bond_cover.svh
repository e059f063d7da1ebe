// Cover points of the bonded block
class tb_bond_cover;
  protected tb_bond_env env;

  function new(tb_bond_env env);
    this.env = env;
  endfunction

  function void sample ();
  endfunction

  function void report();
  endfunction
endclass
