fe/pkg/enm_fe_pkg.sv
fe/pkg/enm_fe_tables_pkg.sv
if/enm_axis_if.sv
fe/if/enm_fe_bb_if.sv
fe/if/enm_fe_ring_rd_if.sv
fe/if/enm_fe_ring_stat_if.sv
fe/if/enm_fe_metric_if.sv
fe/if/enm_fe_rec_if.sv
fe/if/enm_fe_samp_if.sv
fe/if/enm_fe_ctrl_if.sv
common/enm_ram_sp.sv
common/enm_sram_tile.sv
fe/common/enm_fe_cordic.sv
fe/common/enm_fe_divider.sv
-F fe/ddc/enm_fe_ddc.f
-F fe/ring/enm_fe_ring.f
-F fe/corr/enm_fe_corr.f
-F fe/sync/enm_fe_sync.f
-F fe/resamp/enm_fe_resamp.f
-F fe/out/enm_fe_out.f
-F fe/control/enm_fe_control.f
fe/top/enm_fe_top.sv
