../../../../rtl/bf/pkg/enm_bf_pkg.sv
../../../../rtl/bf/if/enm_bf_ctrl_if.sv
../../../../rtl/bf/if/enm_bf_pass_if.sv
../../../../rtl/bf/if/enm_bf_line_rd_if.sv
../../../../rtl/bf/if/enm_bf_tap_if.sv
../../../../rtl/bf/if/enm_bf_beam_if.sv
-F ../../../../rtl/bf/engine/enm_bf_engine.f
../../bind/enm_bf_engine_chk.sv
tb_engine.sv
