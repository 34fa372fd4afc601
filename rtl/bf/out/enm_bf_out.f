enm_bf_out.sv
