rtl/hv_pkg.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_event_if.sv
rtl/hv_enc_pkg.sv
rtl/hv_shift_net.sv
rtl/hv_desc_queue.sv
rtl/hv_enc_desc.sv
rtl/hv_enc_gearbox.sv
rtl/hv_enc_parity.sv
rtl/hv_encoder.sv
