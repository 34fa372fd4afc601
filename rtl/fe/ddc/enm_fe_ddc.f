enm_fe_ddc_filter.sv
enm_fe_ddc.sv
