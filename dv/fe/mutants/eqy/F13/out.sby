[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top out_probe {gold}/fe/pkg/enm_fe_pkg.sv {gold}/fe/pkg/enm_fe_tables_pkg.sv {gold}/if/enm_axis_if.sv {gold}/fe/if/enm_fe_samp_if.sv {gold}/fe/common/enm_fe_cordic.sv {gold}/fe/out/enm_fe_out.sv {eqy}/F13/out_probe.sv
flatten out_probe
rename out_probe out_gold
hierarchy -top out_gold
read_slang --top out_probe {gate}/fe/pkg/enm_fe_pkg.sv {gate}/fe/pkg/enm_fe_tables_pkg.sv {gate}/if/enm_axis_if.sv {gate}/fe/if/enm_fe_samp_if.sv {gate}/fe/common/enm_fe_cordic.sv {gate}/fe/out/enm_fe_out.sv {eqy}/F13/out_probe.sv
flatten out_probe
rename out_probe out_gate
read_slang --top out_miter {gold}/fe/pkg/enm_fe_pkg.sv {eqy}/F13/out_miter.sv
prep -top out_miter
memory_map
