enm_fe_ring.sv
