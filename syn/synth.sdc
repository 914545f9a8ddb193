source [file join [file dirname [info script]] constraints.sdc]

# RESET
# The reset reaches every register and gets its buffer tree only at placement,
# so synthesis leaves it untimed and layout times it with the other ports.
unset_input_delay -clock core_clock [get_ports i_rst_n]

# UNITS ALONE
# Inside the block some unit inputs come straight from a register of another
# unit. A run of such a unit alone gives those inputs a register's
# clock-to-output time and a wire across the block (15 % of the period) in
# place of the block's port delay, so that it times the paths the block has.
# The scheduler's inputs all come from registers: the L1 miss ports, the
# banks' slot-open and the tracker's walk answer. The tracker's fill reports,
# walk results and broadcast valid come from registers of the banks, the
# walker pool and the shootdown engine. Its walk answer ready keeps the full
# port delay, which is its budget behind the scheduler. The whole-block run
# has none of these ports and is not changed.
set unit_registered_inputs [dict create \
  hs_sched {i_miss* i_slot_open* i_walk_ans*} \
  hs_miss_tracker {i_fill_report* i_walk_done* i_inv_valid}]
set unit_name [get_name [current_design]]
if {[dict exists $unit_registered_inputs $unit_name]} {
  set_input_delay -clock core_clock -max [expr {0.15 * $clock_period}] \
    [get_ports [dict get $unit_registered_inputs $unit_name]]
}
