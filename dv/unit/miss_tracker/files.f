+incdir+dv/unit/miss_tracker
rtl/hs_pkg.sv
rtl/hs_ram_2p.sv
rtl/hs_first_one.sv
rtl/hs_onehot_index.sv
rtl/hs_tracker_rr.sv
rtl/hs_tracker_age.sv
rtl/hs_tracker_pending.sv
rtl/hs_fence_cover.sv
rtl/hs_tracker_snoop.sv
rtl/hs_tracker_answer_age.sv
rtl/hs_tracker_walk_pick.sv
rtl/hs_miss_tracker.sv
dv/unit/miss_tracker/tb_miss_tracker_env.sv
dv/unit/miss_tracker/tb_miss_tracker_directed.sv
dv/unit/miss_tracker/tb_miss_tracker.sv
