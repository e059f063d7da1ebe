-f rtl/prim/hv_prim.f
rtl/hv_pkg.sv
rtl/hv_bond_pkg.sv
rtl/hv_stream_if.sv
rtl/hv_bond_fork.sv
rtl/hv_bond_enc_out.sv
syn/hv_bond_enc_out_alone.sv
