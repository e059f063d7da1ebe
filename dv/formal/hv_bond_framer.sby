[tasks]
bond_framer
bond_framer_cover

[options]
bond_framer: mode prove
bond_framer: depth 3
bond_framer_cover: mode cover
bond_framer_cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --top hv_bond_framer_formal hv_pkg.sv hv_bond_pkg.sv hv_stream_if.sv hv_bond_flag_if.sv hv_bond_framer.sv hv_bond_framer_formal.sv
prep -top hv_bond_framer_formal

[files]
rtl/hv_pkg.sv
rtl/hv_bond_pkg.sv
rtl/hv_stream_if.sv
rtl/hv_bond_flag_if.sv
rtl/hv_bond_framer.sv
dv/formal/hv_bond_framer_formal.sv
