[tasks]
l1 l1_model
l1_cover l1_model
engine

[options]
l1: mode prove
l1: depth 6
l1_cover: mode cover
l1_cover: depth 16
engine: mode prove

[engines]
l1: smtbmc yices
l1_cover: smtbmc yices
engine: abc pdr

[script]
l1_model: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_l1_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_stale_formal.sv --top hs_l1_stale_formal
l1_model: prep -top hs_l1_stale_formal
engine: read_slang hs_pkg.sv hs_shootdown.sv hs_shootdown_stale_formal.sv --top hs_shootdown_stale_formal
engine: prep -top hs_shootdown_stale_formal

[files]
formal/hs_l1_stale_formal.sv
formal/hs_shootdown_stale_formal.sv
rtl/hs_first_index.sv
rtl/hs_first_one.sv
rtl/hs_l1_answer.sv
rtl/hs_l1_array.sv
rtl/hs_l1_cover.sv
rtl/hs_l1_history.sv
rtl/hs_l1_miss.sv
rtl/hs_l1_perm.sv
rtl/hs_l1_tlb.sv
rtl/hs_onehot_index.sv
rtl/hs_pkg.sv
rtl/hs_shootdown.sv
