+incdir+dv/unit/l2_bank
rtl/hs_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_first_index.sv
rtl/hs_first_one.sv
rtl/hs_onehot_index.sv
rtl/hs_l2_entry_match.sv
rtl/hs_fence_cover.sv
rtl/hs_l2_miss_queue.sv
rtl/hs_l2_superpages.sv
rtl/hs_l2_inv_ctrl.sv
rtl/hs_l2_plru.sv
rtl/hs_l2_bank.sv
rtl/hs_resp_net.sv
dv/unit/l2_bank/tb_l2_bank_env.sv
dv/unit/l2_bank/tb_resp_net_env.sv
dv/unit/l2_bank/tb_l2_bank_sweep.sv
dv/unit/l2_bank/tb_l2_bank_fault.sv
dv/unit/l2_bank/tb_l2_bank.sv
