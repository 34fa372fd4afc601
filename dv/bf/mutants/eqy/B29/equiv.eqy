[gold]
read_slang --top in_probe {gold}/bf/pkg/enm_bf_pkg.sv {gold}/bf/if/enm_bf_ctrl_if.sv {gold}/bf/if/enm_bf_line_wr_if.sv {gold}/bf/if/enm_bf_pass_if.sv {gold}/bf/in/enm_bf_in.sv {eqy}/in_probe.sv
prep -top in_probe
memory_map

[gate]
read_slang --top in_probe {gate}/bf/pkg/enm_bf_pkg.sv {gate}/bf/if/enm_bf_ctrl_if.sv {gate}/bf/if/enm_bf_line_wr_if.sv {gate}/bf/if/enm_bf_pass_if.sv {gate}/bf/in/enm_bf_in.sv {eqy}/in_probe.sv
prep -top in_probe
memory_map

[strategy sat]
use sat
depth 5
