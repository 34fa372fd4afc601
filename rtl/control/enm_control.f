enm_control.sv
