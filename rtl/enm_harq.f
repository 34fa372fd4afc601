pkg/enm_pkg.sv
pkg/enm_code_pkg.sv
if/enm_axis_if.sv
if/enm_burst_if.sv
if/enm_soft_rd_if.sv
if/enm_job_if.sv
if/enm_trace_if.sv
if/enm_cand_if.sv
if/enm_release_if.sv
if/enm_event_if.sv
if/enm_ctrl_if.sv
common/enm_ram_sp.sv
common/enm_sram_tile.sv
-F ingest/enm_ingest.f
-F sbm/enm_sbm.f
-F viterbi/enm_vit_core.f
-F list/enm_list.f
-F feedback/enm_feedback.f
-F transmit/enm_transmit.f
-F control/enm_control.f
top/enm_harq_top.sv
