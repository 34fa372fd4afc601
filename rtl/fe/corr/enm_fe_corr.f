enm_fe_corr_acc.sv
enm_fe_corr_mac.sv
enm_fe_corr_metric.sv
enm_fe_corr.sv
