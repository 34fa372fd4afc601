../../../../rtl/fe/pkg/enm_fe_pkg.sv
../../../../rtl/fe/pkg/enm_fe_tables_pkg.sv
../../../../rtl/fe/if/enm_fe_metric_if.sv
../../../../rtl/fe/if/enm_fe_rec_if.sv
../../../../rtl/fe/if/enm_fe_ctrl_if.sv
../../../../rtl/fe/common/enm_fe_cordic.sv
../../../../rtl/fe/common/enm_fe_divider.sv
-F ../../../../rtl/fe/sync/enm_fe_sync.f
../../bind/enm_fe_sync_chk.sv
tb_sync.sv
