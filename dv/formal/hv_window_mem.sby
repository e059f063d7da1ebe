[tasks]
window_skip_0
window_skip_1
window_skip_2
window_skip_3
window_skip_4
window_skip_5
window_skip_6
window_skip_7
window_skip_8
window_skip_9
window_skip_10
window_skip_11
window_skip_data

[options]
mode prove
depth 1

[engines]
# Bitwuzla proves the induction step in a third of the time that Yices takes
smtbmc bitwuzla

[script]
window_skip_0: read_slang -D HV_LAYOUT -G FIRST_PART=0 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_1: read_slang -D HV_LAYOUT -G FIRST_PART=2 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_2: read_slang -D HV_LAYOUT -G FIRST_PART=4 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_3: read_slang -D HV_LAYOUT -G FIRST_PART=6 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_4: read_slang -D HV_LAYOUT -G FIRST_PART=8 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_5: read_slang -D HV_LAYOUT -G FIRST_PART=10 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_6: read_slang -D HV_LAYOUT -G FIRST_PART=12 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_7: read_slang -D HV_LAYOUT -G FIRST_PART=14 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_8: read_slang -D HV_LAYOUT -G FIRST_PART=16 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_9: read_slang -D HV_LAYOUT -G FIRST_PART=18 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_10: read_slang -D HV_LAYOUT -G FIRST_PART=20 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_11: read_slang -D HV_LAYOUT -G FIRST_PART=22 -G PART_COUNT=2 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_data: read_slang -D HV_LAYOUT -G DATA=1 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
prep -top hv_window_mem_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/hv_stage_pkg.sv
rtl/prim/hv_prim_pkg.sv
dv/formal/hv_ram_1r1w_free.sv
rtl/hv_window_taps.sv
rtl/hv_window_mem.sv
dv/formal/hv_window_mem_formal.sv
