rtl/bch/hv_bch_code_pkg.sv
rtl/bch/hv_bch_pkg.sv
rtl/bch/hv_bch_syndrome_if.sv
rtl/bch/hv_bch_locator_if.sv
rtl/bch/hv_bch_keq.sv
dv/bch_keq/tb_bch_keq.sv
