enm_fe_ring_chk.sv
enm_fe_corr_chk.sv
enm_fe_ddc_chk.sv
enm_fe_cordic_chk.sv
enm_fe_divider_chk.sv
enm_fe_resamp_chk.sv
enm_fe_out_chk.sv
enm_fe_sync_chk.sv
enm_fe_sync_hist_chk.sv
enm_fe_records_chk.sv
enm_fe_wait_chk.sv
