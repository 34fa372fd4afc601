enm_fe_pkg.sv
enm_fe_tables_pkg.sv
enm_fe_bb_if.sv
enm_fe_ring_rd_if.sv
enm_fe_ring_stat_if.sv
enm_fe_rec_if.sv
enm_fe_samp_if.sv
enm_fe_ctrl_if.sv
enm_fe_ring.sv
enm_fe_resamp_age.sv
enm_fe_resamp_fetch.sv
enm_fe_resamp.sv
ring_ram_sp.sv
ring_farrow_abs.sv
ring_formal.sv
