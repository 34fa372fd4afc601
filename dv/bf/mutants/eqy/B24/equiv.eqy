[gold]
read_slang --top control_ports {gold}/bf/pkg/enm_bf_pkg.sv {gold}/bf/if/enm_bf_ctrl_if.sv {gold}/bf/control/enm_bf_control.sv {eqy}/control_ports.sv
prep -top control_ports
memory_map

[gate]
read_slang --top control_ports {gate}/bf/pkg/enm_bf_pkg.sv {gate}/bf/if/enm_bf_ctrl_if.sv {gate}/bf/control/enm_bf_control.sv {eqy}/control_ports.sv
prep -top control_ports
memory_map

[strategy sat]
use sat
depth 5

# the changed index is proved by the solver-based strategy as well
[strategy sby]
use sby
depth 2
engine smtbmc yices
pin control_ports.u_control.steer_pair
