[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top in_probe {gold}/bf/pkg/enm_bf_pkg.sv {gold}/bf/if/enm_bf_ctrl_if.sv {gold}/bf/if/enm_bf_line_wr_if.sv {gold}/bf/if/enm_bf_pass_if.sv {gold}/bf/in/enm_bf_in.sv {eqy}/in_probe.sv
flatten in_probe
rename in_probe in_gold
hierarchy -top in_gold
read_slang --top in_probe {gate}/bf/pkg/enm_bf_pkg.sv {gate}/bf/if/enm_bf_ctrl_if.sv {gate}/bf/if/enm_bf_line_wr_if.sv {gate}/bf/if/enm_bf_pass_if.sv {gate}/bf/in/enm_bf_in.sv {eqy}/in_probe.sv
flatten in_probe
rename in_probe in_gate
read_slang --top in_miter {gold}/bf/pkg/enm_bf_pkg.sv {eqy}/in_miter.sv
prep -top in_miter
