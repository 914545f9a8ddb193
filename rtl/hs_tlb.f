rtl/hs_pkg.sv
rtl/hs_walk_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_ram_2p.sv
rtl/hs_first_one.sv
rtl/hs_first_index.sv
rtl/hs_onehot_index.sv
rtl/hs_fence_cover.sv
rtl/hs_l1_perm.sv
rtl/hs_l1_array.sv
rtl/hs_l1_answer.sv
rtl/hs_l1_history.sv
rtl/hs_l1_copy.sv
rtl/hs_l1_miss.sv
rtl/hs_l1_tlb.sv
rtl/hs_sched_queue.sv
rtl/hs_sched_rank.sv
rtl/hs_sched_resolve.sv
rtl/hs_sched.sv
rtl/hs_l2_entry_match.sv
rtl/hs_l2_inv_ctrl.sv
rtl/hs_l2_miss_queue.sv
rtl/hs_l2_plru.sv
rtl/hs_l2_superpages.sv
rtl/hs_l2_bank.sv
rtl/hs_resp_net.sv
rtl/hs_tracker_age.sv
rtl/hs_tracker_pending.sv
rtl/hs_tracker_rr.sv
rtl/hs_tracker_snoop.sv
rtl/hs_tracker_answer_age.sv
rtl/hs_tracker_walk_pick.sv
rtl/hs_miss_tracker.sv
rtl/hs_walk_arbiter.sv
rtl/hs_walk_pte_check.sv
rtl/hs_walk_snoop.sv
rtl/hs_walk_step.sv
rtl/hs_victim_choice.sv
rtl/hs_pwc_plru.sv
rtl/hs_pwc.sv
rtl/hs_gtlb.sv
rtl/hs_walker_pool.sv
rtl/hs_axi_rd.sv
rtl/hs_shootdown.sv
rtl/hs_tlb.sv
