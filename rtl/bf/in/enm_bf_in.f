enm_bf_in.sv
