enm_fe_pkg.sv
enm_fe_ctrl_if.sv
enm_fe_control.sv
records_counters_props.sv
records_counters_formal.sv
