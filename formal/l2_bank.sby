[tasks]
prove
bound
slots
slots_wait4
cover

[options]
prove: mode prove
prove: depth 8
bound: mode prove
bound: depth 8
slots: mode prove
slots: depth 8
slots_wait4: mode prove
slots_wait4: depth 8
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
prove: abc pdr
bound: abc pdr
slots: abc pdr
slots_wait4: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang hs_pkg.sv hs_ram_1p.sv hs_first_one.sv hs_onehot_index.sv hs_l2_entry_match.sv hs_fence_cover.sv hs_l2_inv_ctrl.sv hs_l2_miss_queue.sv hs_l2_plru.sv hs_l2_superpages.sv hs_l2_bank.sv hs_l2_bank_formal.sv --top hs_l2_bank_formal
bound: read_slang hs_pkg.sv hs_ram_1p.sv hs_first_one.sv hs_onehot_index.sv hs_l2_entry_match.sv hs_fence_cover.sv hs_l2_inv_ctrl.sv hs_l2_miss_queue.sv hs_l2_plru.sv hs_l2_superpages.sv hs_l2_bank.sv hs_l2_bank_formal.sv --top hs_l2_bank_formal -G BOUNDED=1
slots: read_slang hs_pkg.sv hs_ram_1p.sv hs_first_one.sv hs_onehot_index.sv hs_l2_entry_match.sv hs_fence_cover.sv hs_l2_inv_ctrl.sv hs_l2_miss_queue.sv hs_l2_plru.sv hs_l2_superpages.sv hs_l2_bank.sv hs_l2_bank_formal.sv --top hs_l2_bank_formal -G SLOTS=1 -G CLOSED_RUN=5
slots_wait4: read_slang hs_pkg.sv hs_ram_1p.sv hs_first_one.sv hs_onehot_index.sv hs_l2_entry_match.sv hs_fence_cover.sv hs_l2_inv_ctrl.sv hs_l2_miss_queue.sv hs_l2_plru.sv hs_l2_superpages.sv hs_l2_bank.sv hs_l2_bank_formal.sv --top hs_l2_bank_formal -G SLOTS=1 -G CLOSED_RUN=7 -G TAKE_WAIT=4
cover: read_slang hs_pkg.sv hs_ram_1p.sv hs_first_one.sv hs_onehot_index.sv hs_l2_entry_match.sv hs_fence_cover.sv hs_l2_inv_ctrl.sv hs_l2_miss_queue.sv hs_l2_plru.sv hs_l2_superpages.sv hs_l2_bank.sv hs_l2_bank_formal.sv --top hs_l2_bank_formal
prep -top hs_l2_bank_formal
memory_map
setundef -zero -init

[files]
rtl/hs_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_first_one.sv
rtl/hs_onehot_index.sv
rtl/hs_l2_entry_match.sv
rtl/hs_fence_cover.sv
rtl/hs_l2_inv_ctrl.sv
rtl/hs_l2_miss_queue.sv
rtl/hs_l2_plru.sv
rtl/hs_l2_superpages.sv
rtl/hs_l2_bank.sv
formal/hs_l2_bank_formal.sv
