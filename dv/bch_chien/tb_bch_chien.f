rtl/bch/hv_bch_code_pkg.sv
rtl/bch/hv_bch_pkg.sv
rtl/bch/hv_bch_locator_if.sv
rtl/bch/hv_bch_search_if.sv
rtl/bch/hv_bch_mask_if.sv
rtl/bch/hv_bch_chien_lane.sv
rtl/bch/hv_bch_chien.sv
rtl/check/hv_bch_chien_checker.sv
rtl/check/hv_bch_chien_binds.sv
dv/bch_chien/tb_bch_chien.sv
