enm_fe_control.sv
