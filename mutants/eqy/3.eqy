[gold]
# sizes of the small build
read_slang --unroll-limit=100000 -G NUM_WALKERS=2 --blackboxed-module hs_walk_arbiter --blackboxed-module hs_walk_step --blackboxed-module hs_walk_snoop --blackboxed-module hs_gtlb --blackboxed-module hs_pwc --blackboxed-module fakeram7_128x64 --blackboxed-module fakeregfile_32x46 --top hs_walker_pool gold/mutants/eqy/macros.sv gold/rtl/hs_pkg.sv gold/rtl/hs_walk_pkg.sv gold/rtl/hs_first_index.sv gold/rtl/hs_onehot_index.sv gold/rtl/hs_ram_1p.sv gold/rtl/hs_ram_2p.sv gold/rtl/hs_pwc_plru.sv gold/rtl/hs_victim_choice.sv gold/rtl/hs_walk_arbiter.sv gold/rtl/hs_walk_pte_check.sv gold/rtl/hs_walk_step.sv gold/rtl/hs_fence_cover.sv gold/rtl/hs_walk_snoop.sv gold/rtl/hs_pwc.sv gold/rtl/hs_gtlb.sv gold/rtl/hs_walker_pool.sv
prep -top hs_walker_pool

[gate]
# sizes of the small build
read_slang --unroll-limit=100000 -G NUM_WALKERS=2 --blackboxed-module hs_walk_arbiter --blackboxed-module hs_walk_step --blackboxed-module hs_walk_snoop --blackboxed-module hs_gtlb --blackboxed-module hs_pwc --blackboxed-module fakeram7_128x64 --blackboxed-module fakeregfile_32x46 --top hs_walker_pool gate/mutants/eqy/macros.sv gate/rtl/hs_pkg.sv gate/rtl/hs_walk_pkg.sv gate/rtl/hs_first_index.sv gate/rtl/hs_onehot_index.sv gate/rtl/hs_ram_1p.sv gate/rtl/hs_ram_2p.sv gate/rtl/hs_pwc_plru.sv gate/rtl/hs_victim_choice.sv gate/rtl/hs_walk_arbiter.sv gate/rtl/hs_walk_pte_check.sv gate/rtl/hs_walk_step.sv gate/rtl/hs_fence_cover.sv gate/rtl/hs_walk_snoop.sv gate/rtl/hs_pwc.sv gate/rtl/hs_gtlb.sv gate/rtl/hs_walker_pool.sv
prep -top hs_walker_pool

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
depth 5
timeout 300
