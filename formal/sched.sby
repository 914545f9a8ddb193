[tasks]
slots
credits
bound
bound_wait4
head
cover
bound_cover
rule

[options]
slots: mode prove
slots: depth 7
credits: mode prove
credits: depth 7
bound: mode prove
bound: depth 8
bound_wait4: mode prove
bound_wait4: depth 8
head: mode prove
head: depth 14
cover: mode cover
cover: depth 16
bound_cover: mode cover
bound_cover: depth 28
bound_cover: vcd off
rule: mode prove
rule: depth 6

[engines]
slots: smtbmc bitwuzla
credits: smtbmc bitwuzla
bound: smtbmc bitwuzla
bound_wait4: smtbmc bitwuzla
head: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound_cover: smtbmc bitwuzla
rule: smtbmc bitwuzla

[script]
slots: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=0
credits: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=1
bound: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=2 -G PORT_MISSES=1 -G CLOSED_RUN=5 -G SLOT_GAP=13 -G SETTLE=2 -G BOUND=71
bound_wait4: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=2 -G PORT_MISSES=1 -G CLOSED_RUN=7 -G SLOT_GAP=17 -G SETTLE=2 -G BOUND=87
bound_cover: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=2 -G PORT_MISSES=1 -G CLOSED_RUN=5 -G SLOT_GAP=13 -G SETTLE=2 -G BOUND=71
head: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=3
cover: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=1
rule: read_slang hs_pkg.sv hs_sched_queue.sv hs_sched_rank.sv hs_sched_resolve.sv hs_sched.sv hs_sched_formal.sv --top hs_sched_formal -G CHECK=4
prep -top hs_sched_formal
# The harness invariants are proven by the credits task on every trace of
# the harness, and these tasks only add assumptions, so they are assumed
# here. The solver then checks only the task's own properties at each step.
head: chformal -assert2assume hs_sched_formal/t:$check hs_sched_formal/a_oldest_granted %d
bound: chformal -assert2assume hs_sched_formal/t:$check hs_sched_formal/a_grant_bound hs_sched_formal/a_ahead_score hs_sched_formal/a_ahead_gap hs_sched_formal/a_port_misses hs_sched_formal/a_reset_empty hs_sched_formal/a_gap_closed hs_sched_formal/a_gap_fill hs_sched_formal/a_gap_fill_open hs_sched_formal/a_gap_fill_closed %u %u %u %u %u %u %u %u %d
bound_wait4: chformal -assert2assume hs_sched_formal/t:$check hs_sched_formal/a_grant_bound hs_sched_formal/a_ahead_score hs_sched_formal/a_ahead_gap hs_sched_formal/a_port_misses hs_sched_formal/a_reset_empty hs_sched_formal/a_gap_closed hs_sched_formal/a_gap_fill hs_sched_formal/a_gap_fill_open hs_sched_formal/a_gap_fill_closed %u %u %u %u %u %u %u %u %d
rule: chformal -assert2assume hs_sched_formal/t:$check hs_sched_formal/a_rule_* %d

[files]
rtl/hs_pkg.sv
rtl/hs_sched_queue.sv
rtl/hs_sched_rank.sv
rtl/hs_sched_resolve.sv
rtl/hs_sched.sv
formal/hs_sched_formal.sv
