enm_bf_steer_mac.sv
enm_bf_steer.sv
