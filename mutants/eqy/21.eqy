[gold]
# sizes of the small build
read_slang --unroll-limit=100000 -G NUM_PORTS=4 -G NUM_BANKS=2 --top hs_sched_rank gold/rtl/hs_pkg.sv gold/rtl/hs_sched_rank.sv
prep -top hs_sched_rank

[gate]
# sizes of the small build
read_slang --unroll-limit=100000 -G NUM_PORTS=4 -G NUM_BANKS=2 --top hs_sched_rank gate/rtl/hs_pkg.sv gate/rtl/hs_sched_rank.sv
prep -top hs_sched_rank

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
depth 5
timeout 300
