rtl/hv_stream_if.sv
rtl/bch/hv_bch_code_pkg.sv
rtl/bch/hv_bch_pkg.sv
rtl/bch/hv_bch_word_if.sv
rtl/bch/hv_bch_syndrome_if.sv
rtl/bch/hv_bch_search_if.sv
rtl/bch/hv_bch_credit_if.sv
rtl/bch/hv_bch_event_if.sv
rtl/bch/hv_bch_syndrome.sv
rtl/bch/hv_bch_buffer.sv
dv/bch_front/tb_bch_front.sv
rtl/check/hv_bch_syndrome_checker.sv
rtl/check/hv_bch_buffer_checker.sv
rtl/check/hv_bch_front_binds.sv
