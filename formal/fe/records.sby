[tasks]
count
order
progress
counters
reach

[options]
~reach: mode prove
~reach: depth 3
~reach: timeout 600
reach: mode cover
reach: depth 140
reach: timeout 7200

[engines]
smtbmc bitwuzla

[script]
count: read_slang --top enm_fe_records_formal -F sources_records.f
reach: read_slang --top enm_fe_records_formal -F sources_records.f records_reach_env.sv
order: read_slang --top enm_fe_records_formal -F sources_records.f
progress: read_slang --top enm_fe_records_formal -G BoundedWaits=1 -F sources_records.f
counters: read_slang --top enm_fe_records_counters_formal -F records_counters.f
count: prep -top enm_fe_records_formal
reach: prep -top enm_fe_records_formal
order: prep -top enm_fe_records_formal
progress: prep -top enm_fe_records_formal
counters: prep -top enm_fe_records_counters_formal
count: chformal -remove enm_fe_records_formal/u_props.f_pop_order enm_fe_records_formal/u_props.f_bb_start_order enm_fe_records_formal/u_progress.*
order: chformal -remove enm_fe_records_formal/u_progress.*
order: chformal -assert2assume enm_fe_records_formal/u_props.f_* enm_fe_records_formal/u_props.f_pop_order %d enm_fe_records_formal/u_props.f_bb_start_order %d enm_fe_records_formal/u_props.i_* %u
progress: chformal -assert2assume enm_fe_records_formal/u_props.*
memory_map

[files]
../../rtl/fe/pkg/enm_fe_pkg.sv
../../rtl/fe/pkg/enm_fe_tables_pkg.sv
../../rtl/fe/sync/enm_fe_sync_pkg.sv
../../rtl/if/enm_axis_if.sv
../../rtl/fe/if/enm_fe_metric_if.sv
../../rtl/fe/if/enm_fe_rec_if.sv
../../rtl/fe/if/enm_fe_ring_rd_if.sv
../../rtl/fe/if/enm_fe_ring_stat_if.sv
../../rtl/fe/if/enm_fe_samp_if.sv
../../rtl/fe/if/enm_fe_ctrl_if.sv
../../rtl/fe/sync/enm_fe_sync_track.sv
../../rtl/fe/sync/enm_fe_sync_hist.sv
../../rtl/fe/sync/enm_fe_sync_queue.sv
../../rtl/fe/sync/enm_fe_sync.sv
../../rtl/fe/resamp/enm_fe_resamp_age.sv
../../rtl/fe/resamp/enm_fe_resamp_fetch.sv
../../rtl/fe/resamp/enm_fe_resamp.sv
../../rtl/fe/out/enm_fe_out.sv
../../rtl/fe/control/enm_fe_control.sv
records_pkg.sv
records_calc_abs.sv
records_farrow_abs.sv
records_cordic_abs.sv
records_props.sv
records_progress.sv
records_formal.sv
records_counters_props.sv
records_counters_formal.sv
records_reach_env.sv
sources_records.f
records_counters.f
