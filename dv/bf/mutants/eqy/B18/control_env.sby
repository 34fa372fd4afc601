[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top control_env {gate}/bf/pkg/enm_bf_pkg.sv {gate}/bf/if/enm_bf_ctrl_if.sv {gate}/bf/control/enm_bf_control.sv {eqy}/control_env.sv
prep -top control_env
