-F ../../../rtl/enm_fe.f
-F ../../macro_models/macro_models.f
-F ../bind/enm_fe_bind.f
../bind/enm_fe_top_chk.sv
enm_fe_tb_sys_if.sv
enm_fe_tb_apb_if.sv
enm_fe_tb_adc_if.sv
enm_fe_tb_bb_if.sv
enm_fe_tb_pkg.sv
enm_fe_tb_check_pkg.sv
enm_fe_tb_env_pkg.sv
enm_fe_tb_top.sv
