enm_fe_out.sv
