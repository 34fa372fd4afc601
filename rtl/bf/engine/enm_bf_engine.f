enm_bf_engine.sv
