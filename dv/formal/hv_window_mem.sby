[tasks]
window_skip_0: parts
window_skip_1: parts
window_skip_2: parts
window_skip_3: parts
window_skip_4: parts
window_skip_5: parts
window_skip_6: parts
window_skip_7: parts
window_skip_8: parts
window_skip_9: parts
window_skip_10: parts
window_skip_11: parts
window_skip_data

[options]
mode prove
depth 1

[engines]
# Bitwuzla proves the induction step in a third of the time that Yices takes
smtbmc bitwuzla

[script]
# The part proofs share one elaboration with every part's properties, made by formal.mk,
# and each removes the properties of the parts it does not prove
parts: read_rtlil ../../hv_window_mem_parts.il
window_skip_0: chformal -remove t:$check n:g_residue* %i n:*g_part?0?.* n:*g_part?1?.* %u %d
window_skip_1: chformal -remove t:$check n:g_residue* %i n:*g_part?2?.* n:*g_part?3?.* %u %d
window_skip_2: chformal -remove t:$check n:g_residue* %i n:*g_part?4?.* n:*g_part?5?.* %u %d
window_skip_3: chformal -remove t:$check n:g_residue* %i n:*g_part?6?.* n:*g_part?7?.* %u %d
window_skip_4: chformal -remove t:$check n:g_residue* %i n:*g_part?8?.* n:*g_part?9?.* %u %d
window_skip_5: chformal -remove t:$check n:g_residue* %i n:*g_part?10?.* n:*g_part?11?.* %u %d
window_skip_6: chformal -remove t:$check n:g_residue* %i n:*g_part?12?.* n:*g_part?13?.* %u %d
window_skip_7: chformal -remove t:$check n:g_residue* %i n:*g_part?14?.* n:*g_part?15?.* %u %d
window_skip_8: chformal -remove t:$check n:g_residue* %i n:*g_part?16?.* n:*g_part?17?.* %u %d
window_skip_9: chformal -remove t:$check n:g_residue* %i n:*g_part?18?.* n:*g_part?19?.* %u %d
window_skip_10: chformal -remove t:$check n:g_residue* %i n:*g_part?20?.* n:*g_part?21?.* %u %d
window_skip_11: chformal -remove t:$check n:g_residue* %i n:*g_part?22?.* n:*g_part?23?.* %u %d
parts: select -assert-count 40 t:$check n:g_residue* %i
parts: opt_clean
window_skip_data: read_slang -D HV_LAYOUT -G DATA=1 --top hv_window_mem_formal hv_pkg.sv hv_stage_pkg.sv hv_prim_pkg.sv hv_ram_1r1w_free.sv hv_window_taps.sv hv_window_mem.sv hv_window_mem_formal.sv
window_skip_data: prep -top hv_window_mem_formal
window_skip_data: memory_map

[files]
rtl/hv_pkg.sv
rtl/hv_stage_pkg.sv
rtl/prim/hv_prim_pkg.sv
dv/formal/hv_ram_1r1w_free.sv
rtl/hv_window_taps.sv
rtl/hv_window_mem.sv
dv/formal/hv_window_mem_formal.sv
