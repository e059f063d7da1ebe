-f dv/enc/enc_rtl.f
dv/enc/tb_enc.sv
