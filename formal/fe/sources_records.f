enm_fe_pkg.sv
enm_fe_tables_pkg.sv
enm_fe_sync_pkg.sv
records_pkg.sv
enm_axis_if.sv
enm_fe_metric_if.sv
enm_fe_rec_if.sv
enm_fe_ring_rd_if.sv
enm_fe_ring_stat_if.sv
enm_fe_samp_if.sv
enm_fe_ctrl_if.sv
records_calc_abs.sv
enm_fe_sync_track.sv
enm_fe_sync_hist.sv
enm_fe_sync_queue.sv
enm_fe_sync.sv
records_farrow_abs.sv
enm_fe_resamp_age.sv
enm_fe_resamp_fetch.sv
enm_fe_resamp.sv
records_cordic_abs.sv
enm_fe_out.sv
records_props.sv
records_progress.sv
records_formal.sv
