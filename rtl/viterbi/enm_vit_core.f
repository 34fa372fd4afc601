enm_vit_acs_unit.sv
enm_vit_fetch.sv
enm_vit_acs.sv
enm_vit_trace.sv
enm_vit_core.sv
