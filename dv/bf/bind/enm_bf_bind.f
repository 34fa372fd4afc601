enm_bf_in_chk.sv
enm_bf_line_chk.sv
enm_bf_steer_chk.sv
enm_bf_engine_chk.sv
enm_bf_out_chk.sv
enm_bf_meter_chk.sv
enm_bf_control_chk.sv
enm_bf_top_chk.sv
enm_bf_flow_chk.sv
