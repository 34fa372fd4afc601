bf/pkg/enm_bf_pkg.sv
bf/pkg/enm_bf_farrow_pkg.sv
bf/if/enm_bf_ctrl_if.sv
bf/if/enm_bf_line_wr_if.sv
bf/if/enm_bf_line_rd_if.sv
bf/if/enm_bf_pass_if.sv
bf/if/enm_bf_tap_if.sv
bf/if/enm_bf_beam_if.sv
common/enm_ram_sp.sv
common/enm_sram_tile.sv
-F bf/in/enm_bf_in.f
-F bf/line/enm_bf_line.f
-F bf/steer/enm_bf_steer.f
-F bf/engine/enm_bf_engine.f
-F bf/out/enm_bf_out.f
-F bf/meter/enm_bf_meter.f
-F bf/control/enm_bf_control.f
bf/top/enm_bf_top.sv
