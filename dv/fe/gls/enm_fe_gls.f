-F ../../macro_models/macro_models.f
../bind/enm_fe_top_chk.sv
../tb/enm_fe_tb_sys_if.sv
../tb/enm_fe_tb_apb_if.sv
../tb/enm_fe_tb_adc_if.sv
../tb/enm_fe_tb_bb_if.sv
../tb/enm_fe_tb_pkg.sv
../tb/enm_fe_tb_check_pkg.sv
../tb/enm_fe_tb_env_pkg.sv
../tb/enm_fe_tb_top.sv
enm_fe_gls_chk.sv
