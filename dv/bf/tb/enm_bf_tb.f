-F ../../../rtl/enm_bf.f
-F ../../macro_models/macro_models.f
-F ../bind/enm_bf_bind.f
enm_bf_tb_sys_if.sv
enm_bf_tb_apb_if.sv
enm_bf_tb_arr_if.sv
enm_bf_tb_beam_if.sv
enm_bf_tb_pkg.sv
enm_bf_tb_check_pkg.sv
enm_bf_tb_env_pkg.sv
enm_bf_tb_top.sv
