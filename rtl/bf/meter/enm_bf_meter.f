enm_bf_meter.sv
