enm_bf_line.sv
