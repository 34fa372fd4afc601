enm_fe_resamp_age.sv
enm_fe_resamp_fetch.sv
enm_fe_resamp_farrow.sv
enm_fe_resamp.sv
