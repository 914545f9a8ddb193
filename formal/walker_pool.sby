[tasks]
prove
cover
leaf
close

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
cover: vcd off
leaf: mode bmc
leaf: depth 48
close: mode bmc
close: depth 48

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla
leaf: abc bmc3
close: abc bmc3

[script]
prove: read_slang hs_pkg.sv hs_walk_pkg.sv hs_ram_1p.sv hs_ram_2p.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_victim_choice.sv hs_walk_arbiter.sv hs_fence_cover.sv hs_walk_pte_check.sv hs_walk_snoop.sv hs_walk_step.sv hs_pwc_plru.sv hs_pwc.sv hs_gtlb.sv hs_walker_pool.sv hs_walker_pool_formal.sv --top hs_walker_pool_formal
cover: read_slang hs_pkg.sv hs_walk_pkg.sv hs_ram_1p.sv hs_ram_2p.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_victim_choice.sv hs_walk_arbiter.sv hs_fence_cover.sv hs_walk_pte_check.sv hs_walk_snoop.sv hs_walk_step.sv hs_pwc_plru.sv hs_pwc.sv hs_gtlb.sv hs_walker_pool.sv hs_walker_pool_formal.sv --top hs_walker_pool_formal
leaf: read_slang hs_pkg.sv hs_walk_pkg.sv hs_ram_1p.sv hs_ram_2p.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_victim_choice.sv hs_walk_arbiter.sv hs_fence_cover.sv hs_walk_pte_check.sv hs_walk_snoop.sv hs_walk_step.sv hs_pwc_plru.sv hs_pwc.sv hs_gtlb.sv hs_walker_pool.sv hs_walker_pool_formal.sv --top hs_walker_pool_formal -G VALUE_CHECKS=0 -G REACH=1
close: read_slang hs_pkg.sv hs_walk_pkg.sv hs_ram_1p.sv hs_ram_2p.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_victim_choice.sv hs_walk_arbiter.sv hs_fence_cover.sv hs_walk_pte_check.sv hs_walk_snoop.sv hs_walk_step.sv hs_pwc_plru.sv hs_pwc.sv hs_gtlb.sv hs_walker_pool.sv hs_walker_pool_formal.sv --top hs_walker_pool_formal -G VALUE_CHECKS=0 -G REACH=2
prep -top hs_walker_pool_formal
memory_map
setundef -zero -init

[files]
rtl/hs_pkg.sv
rtl/hs_walk_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_ram_2p.sv
rtl/hs_first_one.sv
rtl/hs_first_index.sv
rtl/hs_onehot_index.sv
rtl/hs_victim_choice.sv
rtl/hs_walk_arbiter.sv
rtl/hs_fence_cover.sv
rtl/hs_walk_pte_check.sv
rtl/hs_walk_snoop.sv
rtl/hs_walk_step.sv
rtl/hs_pwc_plru.sv
rtl/hs_pwc.sv
rtl/hs_gtlb.sv
rtl/hs_walker_pool.sv
formal/hs_walker_pool_formal.sv
formal/hs_walker_pool_dut.svh
formal/hs_walker_pool_inv.svh
