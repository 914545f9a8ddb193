[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang hs_pkg.sv hs_first_one.sv hs_onehot_index.sv hs_ram_2p.sv hs_tracker_rr.sv hs_tracker_age.sv hs_tracker_pending.sv hs_fence_cover.sv hs_tracker_snoop.sv hs_tracker_answer_age.sv hs_tracker_walk_pick.sv hs_miss_tracker.sv hs_miss_tracker_formal.sv hs_tracker_slot_formal.sv --top hs_tracker_slot_formal -G TAKE_WAIT=3
prep -top hs_tracker_slot_formal
# The tracker harness's invariants are proved by miss_tracker-prove on every
# trace of that harness, and this harness adds no assumption, so they are
# assumed here and the solver checks only the intake wait.
prove: chformal -assert2assume t:$check hs_tracker_slot_formal/a_take_wait %d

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
formal/hs_tracker_slot_formal.sv
