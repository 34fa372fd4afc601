[gold]
read_slang --top sbm_ports --empty-blackboxes {eqy}/sram_tile_box.sv {gold}/pkg/enm_pkg.sv {gold}/pkg/enm_code_pkg.sv {gold}/if/enm_burst_if.sv {gold}/if/enm_soft_rd_if.sv {gold}/if/enm_job_if.sv {gold}/if/enm_release_if.sv {gold}/if/enm_event_if.sv {gold}/if/enm_ctrl_if.sv {gold}/common/enm_ram_sp.sv {gold}/sbm/enm_sbm_pkg.sv {gold}/sbm/enm_sbm_pool.sv {gold}/sbm/enm_sbm_rules.sv {gold}/sbm/enm_sbm_combine.sv {gold}/sbm/enm_sbm_soft.sv {gold}/sbm/enm_sbm.sv {eqy}/sbm_ports.sv
prep -top sbm_ports
memory_map

[gate]
read_slang --top sbm_ports --empty-blackboxes {eqy}/sram_tile_box.sv {gate}/pkg/enm_pkg.sv {gate}/pkg/enm_code_pkg.sv {gate}/if/enm_burst_if.sv {gate}/if/enm_soft_rd_if.sv {gate}/if/enm_job_if.sv {gate}/if/enm_release_if.sv {gate}/if/enm_event_if.sv {gate}/if/enm_ctrl_if.sv {gate}/common/enm_ram_sp.sv {gate}/sbm/enm_sbm_pkg.sv {gate}/sbm/enm_sbm_pool.sv {gate}/sbm/enm_sbm_rules.sv {gate}/sbm/enm_sbm_combine.sv {gate}/sbm/enm_sbm_soft.sv {gate}/sbm/enm_sbm.sv {eqy}/sbm_ports.sv
prep -top sbm_ports
memory_map

[match sbm_ports]
gold-nomatch u_sbm.combine_first_q
gold-nomatch u_sbm.combine_start_q
gold-nomatch u_sbm.u_combine.start_first
gold-nomatch u_sbm.u_combine.start

[strategy sat]
use sat
depth 5

# the partitions that hold the two unmatched registers take the sequential proof
[strategy sby]
use sby
depth 8
engine smtbmc yices
pin sbm_ports.u_sbm.u_combine.first_mode
pin sbm_ports.u_sbm.u_combine.walk_active
pin sbm_ports.u_sbm.u_combine.walk_addr
pin sbm_ports.u_sbm.u_combine.walk_bank
pin sbm_ports.u_sbm.u_combine.walk_gap
pin sbm_ports.u_sbm.u_combine.walk_index
pin sbm_ports.u_sbm.u_combine.walk_last_index
pin sbm_ports.u_sbm.u_combine.walk_new_word
pin sbm_ports.u_sbm.u_combine.walk_pattern
pin sbm_ports.u_sbm.u_combine.walk_slot
