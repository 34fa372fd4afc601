../../../rtl/pkg/enm_pkg.sv
../../../rtl/pkg/enm_code_pkg.sv
../../../rtl/if/enm_soft_rd_if.sv
../../../rtl/if/enm_job_if.sv
../../../rtl/if/enm_trace_if.sv
../../../rtl/if/enm_cand_if.sv
../../../rtl/common/enm_ram_sp.sv
../../../rtl/common/enm_sram_tile.sv
-F ../../macro_models/macro_models.f
-F ../../../rtl/viterbi/enm_vit_core.f
-F ../../../rtl/list/enm_list.f
../../bind/enm_vit_core_chk.sv
../../bind/enm_list_chk.sv
dec_tb_pkg.sv
tb_decoder.sv
