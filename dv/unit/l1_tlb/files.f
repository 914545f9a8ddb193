rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_first_index.sv
rtl/hs_onehot_index.sv
rtl/hs_l1_perm.sv
rtl/hs_fence_cover.sv
rtl/hs_l1_answer.sv
rtl/hs_l1_array.sv
rtl/hs_l1_history.sv
rtl/hs_l1_copy.sv
rtl/hs_l1_miss.sv
rtl/hs_l1_tlb.sv
dv/unit/l1_tlb/tb_l1_tlb.sv
