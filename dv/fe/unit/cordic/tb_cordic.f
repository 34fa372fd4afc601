../../../../rtl/fe/pkg/enm_fe_pkg.sv
../../../../rtl/fe/pkg/enm_fe_tables_pkg.sv
../../../../rtl/fe/common/enm_fe_cordic.sv
../../../../rtl/fe/common/enm_fe_divider.sv
../../bind/enm_fe_cordic_chk.sv
../../bind/enm_fe_divider_chk.sv
tb_cordic.sv
