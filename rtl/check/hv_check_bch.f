-f rtl/check/hv_check.f
rtl/check/hv_bch_enc_checker.sv
rtl/check/hv_bch_syndrome_checker.sv
rtl/check/hv_bch_keq_checker.sv
rtl/check/hv_bch_buffer_checker.sv
rtl/check/hv_bch_chien_checker.sv
rtl/check/hv_bch_dec_out_checker.sv
rtl/check/hv_bch_regs_checker.sv
rtl/check/hv_bch_queue_checker.sv
rtl/check/hv_bch_front_binds.sv
rtl/check/hv_bch_keq_binds.sv
rtl/check/hv_bch_chien_binds.sv
rtl/check/hv_bch_encout_binds.sv
rtl/check/hv_bch_top_binds.sv
