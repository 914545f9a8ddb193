[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang hs_pkg.sv hs_first_one.sv hs_onehot_index.sv hs_ram_2p.sv hs_tracker_rr.sv hs_tracker_age.sv hs_tracker_pending.sv hs_fence_cover.sv hs_tracker_snoop.sv hs_tracker_answer_age.sv hs_tracker_walk_pick.sv hs_miss_tracker.sv hs_miss_tracker_formal.sv --top hs_miss_tracker_formal -G PLACE_CHECKS=1
bound: read_slang hs_pkg.sv hs_first_one.sv hs_onehot_index.sv hs_ram_2p.sv hs_tracker_rr.sv hs_tracker_age.sv hs_tracker_pending.sv hs_fence_cover.sv hs_tracker_snoop.sv hs_tracker_answer_age.sv hs_tracker_walk_pick.sv hs_miss_tracker.sv hs_miss_tracker_formal.sv --top hs_miss_tracker_formal -G BOUNDED=1 -G PLACE_CHECKS=1
cover: read_slang hs_pkg.sv hs_first_one.sv hs_onehot_index.sv hs_ram_2p.sv hs_tracker_rr.sv hs_tracker_age.sv hs_tracker_pending.sv hs_fence_cover.sv hs_tracker_snoop.sv hs_tracker_answer_age.sv hs_tracker_walk_pick.sv hs_miss_tracker.sv hs_miss_tracker_formal.sv --top hs_miss_tracker_formal
prep -top hs_miss_tracker_formal

[files]
rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_onehot_index.sv
rtl/hs_ram_2p.sv
rtl/hs_tracker_rr.sv
rtl/hs_tracker_age.sv
rtl/hs_tracker_pending.sv
rtl/hs_fence_cover.sv
rtl/hs_tracker_snoop.sv
rtl/hs_tracker_answer_age.sv
rtl/hs_tracker_walk_pick.sv
rtl/hs_miss_tracker.sv
formal/hs_miss_tracker_formal.sv
formal/hs_miss_tracker_dut.svh
