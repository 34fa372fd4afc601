[gold]
read_slang --top output_ports {gold}/fe/pkg/enm_fe_pkg.sv {gold}/fe/pkg/enm_fe_tables_pkg.sv {gold}/if/enm_axis_if.sv {gold}/fe/if/enm_fe_rec_if.sv {gold}/fe/if/enm_fe_ring_rd_if.sv {gold}/fe/if/enm_fe_ring_stat_if.sv {gold}/fe/if/enm_fe_samp_if.sv {gold}/fe/if/enm_fe_ctrl_if.sv {gold}/fe/common/enm_fe_cordic.sv {gold}/fe/resamp/enm_fe_resamp_age.sv {gold}/fe/resamp/enm_fe_resamp_fetch.sv {gold}/fe/resamp/enm_fe_resamp_farrow.sv {gold}/fe/resamp/enm_fe_resamp.sv {gold}/fe/out/enm_fe_out.sv {eqy}/output_ports.sv
prep -top output_ports
memory_map

[gate]
read_slang --top output_ports {gate}/fe/pkg/enm_fe_pkg.sv {gate}/fe/pkg/enm_fe_tables_pkg.sv {gate}/if/enm_axis_if.sv {gate}/fe/if/enm_fe_rec_if.sv {gate}/fe/if/enm_fe_ring_rd_if.sv {gate}/fe/if/enm_fe_ring_stat_if.sv {gate}/fe/if/enm_fe_samp_if.sv {gate}/fe/if/enm_fe_ctrl_if.sv {gate}/fe/common/enm_fe_cordic.sv {gate}/fe/resamp/enm_fe_resamp_age.sv {gate}/fe/resamp/enm_fe_resamp_fetch.sv {gate}/fe/resamp/enm_fe_resamp_farrow.sv {gate}/fe/resamp/enm_fe_resamp.sv {gate}/fe/out/enm_fe_out.sv {eqy}/output_ports.sv
prep -top output_ports
memory_map

# The output unit and the resampler's beat register can differ after a reset that takes a
# beat, so they and every signal that follows the output unit's ready stay unmatched.
[match output_ports]
gold-nomatch u_out.*
gold-nomatch samp.*
gold-nomatch m_bb.*
gold-nomatch u_resamp.samp_*
gold-nomatch u_resamp.out_pop
gold-nomatch u_resamp.load_cut
gold-nomatch u_resamp.burst_done

[strategy sat]
use sat
depth 5
timeout 120

# every partition that holds a signal of the output unit or the beat register, or one of
# their names, takes the property directed proof
[strategy pdr]
use sby
engine abc pdr
pin output_ports.m_bb_beat
pin output_ports.u_resamp.state
pin output_ports.u_resamp.rst_n
pin output_ports.u_resamp.rec_q.338
pin output_ports.u_resamp.rec_q.322
pin output_ports.u_resamp.rec_q.274
pin output_ports.u_resamp.rec_q.242
pin output_ports.u_resamp.rec_q.210
pin output_ports.u_resamp.rec_q.162
pin output_ports.u_resamp.rec_q.130
pin output_ports.u_resamp.rec_q.114
pin output_ports.u_resamp.rec_q.100
pin output_ports.u_resamp.rec_q.46
pin output_ports.u_resamp.rec_q.10
pin output_ports.u_resamp.out_rd_ptr
pin output_ports.u_resamp.out_count
pin output_ports.u_resamp.need
pin output_ports.u_resamp.loaded
pin output_ports.u_resamp.in_flight
pin output_ports.u_resamp.frac_low_q
pin output_ports.u_resamp.frac_high_q
pin output_ports.u_resamp.delivered
pin output_ports.u_resamp.clk
pin output_ports.u_resamp.all_issued
pin output_ports.ctrl.ev_cut_burst
