enm_sbm_pkg.sv
enm_sbm_pool.sv
enm_sbm_rules.sv
enm_sbm_combine.sv
enm_sbm_soft.sv
enm_sbm.sv
