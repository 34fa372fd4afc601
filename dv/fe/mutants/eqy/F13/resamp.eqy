[gold]
read_slang --top resamp_ports {gold}/fe/pkg/enm_fe_pkg.sv {gold}/fe/pkg/enm_fe_tables_pkg.sv {gold}/fe/if/enm_fe_rec_if.sv {gold}/fe/if/enm_fe_ring_rd_if.sv {gold}/fe/if/enm_fe_ring_stat_if.sv {gold}/fe/if/enm_fe_samp_if.sv {gold}/fe/if/enm_fe_ctrl_if.sv {gold}/fe/resamp/enm_fe_resamp_age.sv {gold}/fe/resamp/enm_fe_resamp_fetch.sv {gold}/fe/resamp/enm_fe_resamp_farrow.sv {gold}/fe/resamp/enm_fe_resamp.sv {eqy}/F13/resamp_ports.sv
prep -top resamp_ports
memory_map

[gate]
read_slang --top resamp_ports -D READY_GATED {gate}/fe/pkg/enm_fe_pkg.sv {gate}/fe/pkg/enm_fe_tables_pkg.sv {gate}/fe/if/enm_fe_rec_if.sv {gate}/fe/if/enm_fe_ring_rd_if.sv {gate}/fe/if/enm_fe_ring_stat_if.sv {gate}/fe/if/enm_fe_samp_if.sv {gate}/fe/if/enm_fe_ctrl_if.sv {gate}/fe/resamp/enm_fe_resamp_age.sv {gate}/fe/resamp/enm_fe_resamp_fetch.sv {gate}/fe/resamp/enm_fe_resamp_farrow.sv {gate}/fe/resamp/enm_fe_resamp.sv {eqy}/F13/resamp_ports.sv
prep -top resamp_ports
memory_map

# Ready and every signal that follows it differ in reset cycles, and the beat register can
# differ after one, so they stay unmatched.
[match resamp_ports]
gold-nomatch samp.ready
gold-nomatch samp.valid
gold-nomatch samp.start
gold-nomatch samp.last
gold-nomatch samp.cut
gold-nomatch samp.sample_i
gold-nomatch samp.sample_q
gold-nomatch u_resamp.samp_valid
gold-nomatch u_resamp.samp_start
gold-nomatch u_resamp.samp_last
gold-nomatch u_resamp.samp_cut
gold-nomatch u_resamp.samp_data
gold-nomatch u_resamp.samp_free
gold-nomatch u_resamp.samp_fire
gold-nomatch u_resamp.load_start
gold-nomatch u_resamp.out_pop
gold-nomatch u_resamp.load_cut
gold-nomatch u_resamp.burst_done

[strategy sat]
use sat
depth 5
timeout 120

# every partition that holds one of them takes the property directed proof
[strategy pdr]
use sby
engine abc pdr
pin resamp_ports.samp_beat
pin resamp_ports.ctrl.ev_cut_burst
pin resamp_ports.u_resamp.state
pin resamp_ports.u_resamp.out_rd_ptr
pin resamp_ports.u_resamp.out_count
pin resamp_ports.u_resamp.in_flight
pin resamp_ports.u_resamp.loaded
pin resamp_ports.u_resamp.delivered
