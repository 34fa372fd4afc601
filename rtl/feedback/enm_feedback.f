enm_feedback_crc.sv
enm_feedback_out.sv
enm_feedback_counters.sv
enm_feedback.sv
