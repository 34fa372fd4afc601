enm_ingest.sv
