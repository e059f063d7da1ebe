rtl/hv_pkg.sv
rtl/hv_apb_if.sv
rtl/hv_reg_access_if.sv
rtl/hv_irq_if.sv
rtl/hv_stream_if.sv
rtl/hv_apb_completer.sv
rtl/hv_irq_unit.sv
rtl/bch/hv_bch_code_pkg.sv
rtl/bch/hv_bch_pkg.sv
rtl/bch/hv_bch_mask_if.sv
rtl/bch/hv_bch_credit_if.sv
rtl/bch/hv_bch_event_if.sv
rtl/bch/hv_bch_enc.sv
rtl/bch/hv_bch_dec_out.sv
rtl/bch/hv_bch_regs.sv
dv/bch_encout/tb_bch_encout.sv
