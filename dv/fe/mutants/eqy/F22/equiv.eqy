[gold]
read_slang --top control_ports {gold}/fe/pkg/enm_fe_pkg.sv {gold}/fe/if/enm_fe_ctrl_if.sv {gold}/fe/control/enm_fe_control.sv {eqy}/control_ports.sv
prep -top control_ports
memory_map

[gate]
read_slang --top control_ports {gate}/fe/pkg/enm_fe_pkg.sv {gate}/fe/if/enm_fe_ctrl_if.sv {gate}/fe/control/enm_fe_control.sv {eqy}/control_ports.sv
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
pin control_ports.u_control.format_idx
