enm_bf_control.sv
