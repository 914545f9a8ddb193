-f rtl/hs_tlb.f
+incdir+dv/top
+define+TB_LATE_MISS_WALKS
dv/top/tb_mem_pkg.sv
dv/top/tb_model_pkg.sv
dv/top/tb_env_pkg.sv
dv/top/tb_top_props.sv
dv/top/tb_contract_props.sv
dv/top/tb_top.sv
