[gold]
read_slang --top farrow_ports {gold}/fe/pkg/enm_fe_pkg.sv {gold}/fe/pkg/enm_fe_tables_pkg.sv {gold}/fe/resamp/enm_fe_resamp_farrow.sv {eqy}/farrow_ports.sv
prep -top farrow_ports
memory_map

[gate]
read_slang --top farrow_ports {gate}/fe/pkg/enm_fe_pkg.sv {gate}/fe/pkg/enm_fe_tables_pkg.sv {gate}/fe/resamp/enm_fe_resamp_farrow.sv {eqy}/farrow_ports.sv
prep -top farrow_ports
memory_map

[match farrow_ports]
gold-nomatch flush_q
gold-nomatch reset_q
gold-nomatch reset_qq
gold-nomatch flush
gold-nomatch u_farrow.flush
gold-nomatch u_farrow.w_valid
gold-nomatch u_farrow.w_take
gold-nomatch u_farrow.w_set
gold-nomatch u_farrow.tag_valid
gold-nomatch u_farrow.horner_state
gold-nomatch u_farrow.g_horner*.taken_q
gold-nomatch u_farrow.g_horner*.y_low_q
gold-nomatch u_farrow.g_horner*.y_high_q
gold-nomatch u_farrow.g_horner*.y

[strategy sat]
use sat
depth 5
timeout 60

# every partition that holds an unmatched register or the flush path takes the property
# directed proof, which finds the invariant that ties the gold and gate copies together
[strategy pdr]
use sby
engine abc pdr
pin farrow_ports.u_farrow.done
pin farrow_ports.u_farrow.g_horner.0.carry_q
pin farrow_ports.u_farrow.g_horner.0.high_hh_q
pin farrow_ports.u_farrow.g_horner.0.high_hl_q
pin farrow_ports.u_farrow.g_horner.0.high_lh_q
pin farrow_ports.u_farrow.g_horner.0.high_ll_q
pin farrow_ports.u_farrow.g_horner.0.high_q
pin farrow_ports.u_farrow.g_horner.0.low_hh_q
pin farrow_ports.u_farrow.g_horner.0.low_hl_q
pin farrow_ports.u_farrow.g_horner.0.low_lh_q
pin farrow_ports.u_farrow.g_horner.0.low_ll_q
pin farrow_ports.u_farrow.g_horner.0.low_q
pin farrow_ports.u_farrow.g_horner.0.round_high_q
pin farrow_ports.u_farrow.g_horner.0.round_low_q
pin farrow_ports.u_farrow.g_horner.0.rounded_q
pin farrow_ports.u_farrow.g_horner.1.carry_q
pin farrow_ports.u_farrow.g_horner.1.high_hh_q
pin farrow_ports.u_farrow.g_horner.1.high_hl_q
pin farrow_ports.u_farrow.g_horner.1.high_lh_q
pin farrow_ports.u_farrow.g_horner.1.high_ll_q
pin farrow_ports.u_farrow.g_horner.1.high_q
pin farrow_ports.u_farrow.g_horner.1.low_hh_q
pin farrow_ports.u_farrow.g_horner.1.low_hl_q
pin farrow_ports.u_farrow.g_horner.1.low_lh_q
pin farrow_ports.u_farrow.g_horner.1.low_ll_q
pin farrow_ports.u_farrow.g_horner.1.low_q
pin farrow_ports.u_farrow.g_horner.1.round_high_q
pin farrow_ports.u_farrow.g_horner.1.round_low_q
pin farrow_ports.u_farrow.g_horner.1.rounded_q
pin farrow_ports.u_farrow.horner_last_q
pin farrow_ports.u_farrow.horner_m
pin farrow_ports.u_farrow.horner_mu
pin farrow_ports.u_farrow.issue_k
pin farrow_ports.u_farrow.issue_m
pin farrow_ports.u_farrow.op_valid_q
pin farrow_ports.u_farrow.result.0
pin farrow_ports.u_farrow.result.16
pin farrow_ports.u_farrow.running
pin farrow_ports.u_farrow.w_q.0
pin farrow_ports.u_farrow.w_q.1
