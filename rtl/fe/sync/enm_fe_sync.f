enm_fe_sync_pkg.sv
enm_fe_sync_mul.sv
enm_fe_sync_track.sv
enm_fe_sync_hist.sv
enm_fe_sync_refine.sv
enm_fe_sync_calc.sv
enm_fe_sync_queue.sv
enm_fe_sync.sv
