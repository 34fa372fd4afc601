[tasks]
rule
age
hist

[options]
timeout 600
rule: mode prove
rule: depth 4
age: mode prove
age: depth 1
hist: mode prove
hist: depth 6

[engines]
rule: smtbmc bitwuzla
age: smtbmc bitwuzla
hist: smtbmc bitwuzla

[script]
rule: read_slang --top enm_fe_ring_formal -F ring_sources.f
age: read_slang --top enm_fe_ring_age_formal enm_fe_pkg.sv enm_fe_resamp_age.sv ring_age_formal.sv
hist: read_slang --top enm_fe_ring_hist_formal enm_fe_pkg.sv enm_fe_sync_pkg.sv enm_fe_sync_hist.sv ring_hist_formal.sv
rule: prep -top enm_fe_ring_formal
age: prep -top enm_fe_ring_age_formal
hist: prep -top enm_fe_ring_hist_formal

[files]
../../rtl/fe/pkg/enm_fe_pkg.sv
../../rtl/fe/pkg/enm_fe_tables_pkg.sv
../../rtl/fe/if/enm_fe_bb_if.sv
../../rtl/fe/if/enm_fe_ring_rd_if.sv
../../rtl/fe/if/enm_fe_ring_stat_if.sv
../../rtl/fe/if/enm_fe_rec_if.sv
../../rtl/fe/if/enm_fe_samp_if.sv
../../rtl/fe/if/enm_fe_ctrl_if.sv
../../rtl/fe/ring/enm_fe_ring.sv
../../rtl/fe/resamp/enm_fe_resamp_age.sv
../../rtl/fe/resamp/enm_fe_resamp_fetch.sv
../../rtl/fe/resamp/enm_fe_resamp.sv
../../rtl/fe/sync/enm_fe_sync_pkg.sv
../../rtl/fe/sync/enm_fe_sync_hist.sv
ring_ram_sp.sv
ring_farrow_abs.sv
ring_formal.sv
ring_age_formal.sv
ring_hist_formal.sv
ring_sources.f
