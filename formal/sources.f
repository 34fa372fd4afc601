enm_pkg.sv
enm_code_pkg.sv
enm_burst_if.sv
enm_soft_rd_if.sv
enm_job_if.sv
enm_release_if.sv
enm_event_if.sv
enm_ctrl_if.sv
enm_ram_sp.sv
enm_sbm_pkg.sv
enm_sbm_pool.sv
enm_sbm_rules.sv
enm_sbm_soft.sv
enm_sbm.sv
enm_sbm_props.sv
enm_sbm_formal.sv
