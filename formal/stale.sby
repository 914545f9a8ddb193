[tasks]
l1 l1_model
l1_cover l1_model
bank bank_model
bank_cover bank_model
tracker tracker_model
tracker_cover tracker_model
walker walker_model
walker_cover walker_model
engine
compose compose_model
compose_cover compose_model

[options]
l1: mode prove
l1: depth 6
l1_cover: mode cover
l1_cover: depth 16
bank: mode prove
bank: depth 8
bank_cover: mode cover
bank_cover: depth 20
tracker: mode prove
tracker: depth 6
tracker_cover: mode cover
tracker_cover: depth 24
walker: mode prove
walker: depth 8
walker_cover: mode cover
walker_cover: depth 40
engine: mode prove
compose: mode prove
compose: depth 4
compose_cover: mode cover
compose_cover: depth 16

[engines]
l1: smtbmc yices
l1_cover: smtbmc yices
bank: smtbmc yices
bank_cover: smtbmc yices
tracker: smtbmc yices
tracker_cover: smtbmc yices
walker: smtbmc yices
walker_cover: smtbmc yices
engine: abc pdr
compose: smtbmc yices
compose_cover: smtbmc yices

[script]
l1_model: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_stale_formal.sv --top hs_l1_stale_formal
l1_model: prep -top hs_l1_stale_formal
bank_model: read_slang hs_pkg.sv hs_first_one.sv hs_onehot_index.sv hs_ram_1p.sv hs_l2_entry_match.sv hs_fence_cover.sv hs_l2_plru.sv hs_l2_superpages.sv hs_l2_miss_queue.sv hs_l2_inv_ctrl.sv hs_l2_bank.sv hs_l2_bank_stale_formal.sv --top hs_l2_bank_stale_formal
bank_model: prep -top hs_l2_bank_stale_formal
tracker_model: read_slang hs_pkg.sv hs_first_one.sv hs_onehot_index.sv hs_ram_2p.sv hs_tracker_rr.sv hs_tracker_age.sv hs_tracker_pending.sv hs_fence_cover.sv hs_tracker_snoop.sv hs_tracker_answer_age.sv hs_tracker_walk_pick.sv hs_miss_tracker.sv hs_miss_tracker_stale_formal.sv --top hs_miss_tracker_stale_formal
tracker_model: prep -top hs_miss_tracker_stale_formal
walker_model: read_slang hs_pkg.sv hs_walk_pkg.sv hs_ram_1p.sv hs_ram_2p.sv hs_first_index.sv hs_onehot_index.sv hs_walk_arbiter.sv hs_walk_pte_check.sv hs_walk_snoop.sv hs_walk_step.sv hs_pwc_plru.sv hs_victim_choice.sv hs_pwc.sv hs_gtlb.sv hs_walker_pool.sv hs_walker_pool_stale_formal.sv --top hs_walker_pool_stale_formal
walker_model: prep -top hs_walker_pool_stale_formal
engine: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_stale_formal.sv --top hs_shootdown_stale_formal
engine: prep -top hs_shootdown_stale_formal
compose_model: read_slang hs_pkg.sv hs_tlb_compose_stale_formal.sv --top hs_tlb_compose_stale_formal
compose_model: prep -top hs_tlb_compose_stale_formal

[files]
formal/hs_l1_stale_formal.sv
formal/hs_l2_bank_stale_formal.sv
formal/hs_miss_tracker_stale_formal.sv
formal/hs_miss_tracker_dut.svh
formal/hs_shootdown_stale_formal.sv
formal/hs_tlb_compose_stale_formal.sv
formal/hs_walker_pool_stale_formal.sv
rtl/hs_first_index.sv
rtl/hs_first_one.sv
rtl/hs_gtlb.sv
rtl/hs_l1_answer.sv
rtl/hs_l1_array.sv
rtl/hs_l1_copy.sv
rtl/hs_fence_cover.sv
rtl/hs_l1_history.sv
rtl/hs_l1_miss.sv
rtl/hs_l1_perm.sv
rtl/hs_l1_tlb.sv
rtl/hs_l2_bank.sv
rtl/hs_l2_entry_match.sv
rtl/hs_l2_inv_ctrl.sv
rtl/hs_l2_miss_queue.sv
rtl/hs_l2_plru.sv
rtl/hs_l2_superpages.sv
rtl/hs_miss_tracker.sv
rtl/hs_onehot_index.sv
rtl/hs_pkg.sv
rtl/hs_pwc.sv
rtl/hs_pwc_plru.sv
rtl/hs_ram_1p.sv
rtl/hs_ram_2p.sv
rtl/hs_shootdown.sv
rtl/hs_victim_choice.sv
rtl/hs_tracker_age.sv
rtl/hs_tracker_answer_age.sv
rtl/hs_tracker_pending.sv
rtl/hs_tracker_rr.sv
rtl/hs_tracker_snoop.sv
rtl/hs_tracker_walk_pick.sv
rtl/hs_walk_arbiter.sv
rtl/hs_walk_pkg.sv
rtl/hs_walk_pte_check.sv
rtl/hs_walk_snoop.sv
rtl/hs_walk_step.sv
rtl/hs_walker_pool.sv
