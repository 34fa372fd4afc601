[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top steer_probe {gold}/bf/pkg/enm_bf_pkg.sv {gold}/bf/pkg/enm_bf_farrow_pkg.sv {gold}/bf/if/enm_bf_ctrl_if.sv {gold}/bf/if/enm_bf_pass_if.sv {gold}/bf/if/enm_bf_tap_if.sv {gold}/common/enm_ram_sp.sv {eqy}/../../../mutants/eqy/sram_tile_box.sv {gold}/bf/steer/enm_bf_steer_mac.sv {gold}/bf/steer/enm_bf_steer.sv {eqy}/steer_probe.sv
flatten steer_probe
rename steer_probe steer_gold
hierarchy -top steer_gold
read_slang --top steer_probe {gate}/bf/pkg/enm_bf_pkg.sv {gate}/bf/pkg/enm_bf_farrow_pkg.sv {gate}/bf/if/enm_bf_ctrl_if.sv {gate}/bf/if/enm_bf_pass_if.sv {gate}/bf/if/enm_bf_tap_if.sv {gate}/common/enm_ram_sp.sv {eqy}/../../../mutants/eqy/sram_tile_box.sv {gate}/bf/steer/enm_bf_steer_mac.sv {gate}/bf/steer/enm_bf_steer.sv {eqy}/steer_probe.sv
flatten steer_probe
rename steer_probe steer_gate
read_slang --top steer_miter {gold}/bf/pkg/enm_bf_pkg.sv {eqy}/steer_miter.sv
prep -top steer_miter
