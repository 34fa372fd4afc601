[gold]
read_slang --top ingest_ports --empty-blackboxes {eqy}/sram_tile_box.sv {gold}/pkg/enm_pkg.sv {gold}/pkg/enm_code_pkg.sv {gold}/if/enm_axis_if.sv {gold}/if/enm_burst_if.sv {gold}/if/enm_ctrl_if.sv {gold}/common/enm_ram_sp.sv {gold}/ingest/enm_ingest.sv {eqy}/ingest_ports.sv
prep -top ingest_ports
memory_map

[gate]
read_slang --top ingest_ports --empty-blackboxes {eqy}/sram_tile_box.sv {gate}/pkg/enm_pkg.sv {gate}/pkg/enm_code_pkg.sv {gate}/if/enm_axis_if.sv {gate}/if/enm_burst_if.sv {gate}/if/enm_ctrl_if.sv {gate}/common/enm_ram_sp.sv {gate}/ingest/enm_ingest.sv {eqy}/ingest_ports.sv
prep -top ingest_ports
memory_map

[strategy sat]
use sat
depth 5

# the changed compare is proved by the solver-based strategy as well
[strategy sby]
use sby
depth 2
engine smtbmc yices
pin ingest_ports.u_ingest.sat_mag
