rtl/hs_pkg.sv
rtl/hs_sched_queue.sv
rtl/hs_sched_rank.sv
rtl/hs_sched_resolve.sv
rtl/hs_sched.sv
dv/unit/sched/tb_sched.sv
