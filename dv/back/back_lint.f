-f rtl/prim/hv_prim.f
rtl/hv_pkg.sv
rtl/hv_flow_if.sv
rtl/hv_slot_if.sv
rtl/hv_channel_if.sv
rtl/hv_decision_if.sv
rtl/hv_event_if.sv
rtl/hv_shift_net.sv
rtl/hv_syndrome.sv
rtl/hv_egress.sv
dv/back/back_lint_top.sv
