[gold]
# sizes of the small build
read_slang --unroll-limit=100000 -G NUM_PORTS=4 -G NUM_BANKS=2 --top hs_sched_resolve gold/rtl/hs_pkg.sv gold/rtl/hs_sched_resolve.sv
prep -top hs_sched_resolve

[gate]
# sizes of the small build
read_slang --unroll-limit=100000 -G NUM_PORTS=4 -G NUM_BANKS=2 --top hs_sched_resolve gate/rtl/hs_pkg.sv gate/rtl/hs_sched_resolve.sv
prep -top hs_sched_resolve

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
depth 5
timeout 300
