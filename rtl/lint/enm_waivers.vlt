`verilator_config

// the package carries constants of the specification that only the testbench and checkers use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/enm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/enm_code_pkg.sv"

// soft-buffer words hold ten 6-bit llrs, so bits 63:60 are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/enm_soft_rd_if.sv" -match "*rsp_data*"

// behavioural macro models leave the bist and delay-select pins open
lint_off -rule UNUSEDSIGNAL -file "*dv/macro_models/*"
lint_off -rule UNUSEDPARAM -file "*rtl/fe/pkg/enm_fe_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fe/pkg/enm_fe_tables_pkg.sv"

// the beamformer package carries constants of the specification shared by every unit and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/bf/pkg/enm_bf_pkg.sv"

// the beam interface instance at the top level and the beam index inside it share the name beam
lint_off -rule VARHIDDEN -file "*rtl/bf/if/enm_bf_beam_if.sv" -match "*'beam'*"
