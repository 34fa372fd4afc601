enm_transmit_chk.sv
enm_ingest_chk.sv
enm_feedback_chk.sv
enm_control_chk.sv
enm_vit_core_chk.sv
enm_list_chk.sv
enm_sbm_combine_chk.sv
enm_sbm_chk.sv
enm_sbm_sva.sv
