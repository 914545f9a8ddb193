[tasks]
prove
mshrs
mshrs4
spans
bound
cover

[options]
prove: mode prove
prove: depth 4
mshrs: mode prove
mshrs: depth 4
mshrs4: mode prove
mshrs4: depth 4
spans: mode prove
spans: depth 4
bound: mode prove
bound: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
mshrs: smtbmc yices
mshrs4: smtbmc yices
spans: smtbmc yices
bound: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_tlb_formal.sv --top hs_l1_tlb_formal
spans: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_tlb_formal.sv --top hs_l1_tlb_formal -G ENTRIES=8 -G PAGE_BITS=3
mshrs: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_tlb_formal.sv --top hs_l1_tlb_formal -G MSHRS=2
mshrs4: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_tlb_formal.sv --top hs_l1_tlb_formal -G MSHRS=4 -G TAG_BITS=2 -G PAGE_BITS=2
bound: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_tlb_formal.sv --top hs_l1_tlb_formal -G BOUNDED=1
cover: read_slang hs_pkg.sv hs_first_one.sv hs_first_index.sv hs_onehot_index.sv hs_fence_cover.sv hs_l1_perm.sv hs_l1_answer.sv hs_l1_history.sv hs_l1_array.sv hs_l1_copy.sv hs_l1_miss.sv hs_l1_tlb.sv hs_l1_tlb_formal.sv --top hs_l1_tlb_formal
prep -top hs_l1_tlb_formal
memory_map
setundef -zero -init

[files]
rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_first_index.sv
rtl/hs_onehot_index.sv
rtl/hs_fence_cover.sv
rtl/hs_l1_perm.sv
rtl/hs_l1_answer.sv
rtl/hs_l1_history.sv
rtl/hs_l1_array.sv
rtl/hs_l1_copy.sv
rtl/hs_l1_miss.sv
rtl/hs_l1_tlb.sv
formal/hs_l1_tlb_formal.sv
formal/hs_l1_tlb_dut.svh
