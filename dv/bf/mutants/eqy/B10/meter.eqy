[gold]
read_slang --top meter_ports {gold}/bf/pkg/enm_bf_pkg.sv {gold}/bf/if/enm_bf_ctrl_if.sv {gold}/bf/if/enm_bf_line_wr_if.sv {gold}/bf/if/enm_bf_pass_if.sv {gold}/bf/if/enm_bf_beam_if.sv {gold}/bf/meter/enm_bf_meter.sv {eqy}/meter_ports.sv
prep -top meter_ports
memory_map

[gate]
read_slang --top meter_ports {gate}/bf/pkg/enm_bf_pkg.sv {gate}/bf/if/enm_bf_ctrl_if.sv {gate}/bf/if/enm_bf_line_wr_if.sv {gate}/bf/if/enm_bf_pass_if.sv {gate}/bf/if/enm_bf_beam_if.sv {gate}/bf/meter/enm_bf_meter.sv {eqy}/meter_ports.sv
prep -top meter_ports
memory_map

[strategy sat]
use sat
depth 5

# the select is compared at the wrapper's input, so its limit reaches the proof
[match meter_ports]
gold-nomatch ctrl.meter_sel
gold-nomatch u_meter.ctrl.meter_sel

[strategy sby]
use sby
depth 2
engine smtbmc yices
pin meter_ports.u_meter.selected
