../../../../rtl/bf/pkg/enm_bf_pkg.sv
../../../../rtl/bf/pkg/enm_bf_farrow_pkg.sv
../../../../rtl/bf/if/enm_bf_ctrl_if.sv
../../../../rtl/bf/if/enm_bf_pass_if.sv
../../../../rtl/bf/if/enm_bf_tap_if.sv
../../../../rtl/common/enm_ram_sp.sv
../../../../rtl/common/enm_sram_tile.sv
-F ../../../macro_models/macro_models.f
-F ../../../../rtl/bf/steer/enm_bf_steer.f
../../bind/enm_bf_steer_chk.sv
tb_steer.sv
