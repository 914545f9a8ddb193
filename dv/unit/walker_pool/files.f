rtl/hs_pkg.sv
rtl/hs_walk_pkg.sv
rtl/hs_first_index.sv
rtl/hs_onehot_index.sv
rtl/hs_walk_arbiter.sv
rtl/hs_fence_cover.sv
rtl/hs_walk_pte_check.sv
rtl/hs_walk_step.sv
rtl/hs_walk_snoop.sv
rtl/hs_ram_1p.sv
rtl/hs_ram_2p.sv
rtl/hs_victim_choice.sv
rtl/hs_pwc_plru.sv
rtl/hs_pwc.sv
rtl/hs_gtlb.sv
rtl/hs_walker_pool.sv
dv/unit/walker_pool/tb_walk_model_pkg.sv
dv/unit/walker_pool/tb_walker_pool.sv
