enm_tx_pkg.sv
enm_tx_ilv.sv
enm_tx_encoder.sv
enm_tx_readout.sv
enm_transmit.sv
