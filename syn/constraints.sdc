# CLOCK
# 600 MHz core clock, in the picoseconds of the ASAP7 libraries
set clock_period 1667
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT DELAYS
# The cores, the fence bus and the memory side register both ends, so each
# port gets a third of the period outside the block at most.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min 40 $data_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min -20 [all_outputs]

# UNITS ALONE
# Inside the block some unit inputs come straight from a register of another
# unit. A run of such a unit alone gives those inputs a register's
# clock-to-output time and a wire across the block (15 % of the period) in
# place of the block's port delay, so that it times the paths the block has.
# The scheduler's L1 miss ports and the tracker's walk answer come from
# registers. The banks' slot offer (i_slot_open_next) does not. Each bank
# computes it in the cycle from its miss count, the lookup valid and the
# broadcast's set-read plan, and the scheduler passes it through one gate
# into its own register. It keeps the full port delay as its budget behind
# the banks. The tracker's fill reports, walk results and broadcasts come
# from registers of the banks, the walker pool and the shootdown engine. Its
# walk answer ready keeps the full port delay, which is its budget behind
# the scheduler. The whole-block run has none of these ports and is not
# changed.
# The L1's fills leave a register of the response network, its broadcasts one
# of the shootdown engine and its miss credits one of the scheduler. Its
# lookups come from the core and keep the port delay.
# A unit is known by an input that only it has: the L1 by its miss credits,
# the scheduler by its slot offer, the tracker by its fill reports.
set unit_registered_inputs [dict create \
  i_miss_credit* {i_fill* i_inv* i_miss_credit*} \
  i_slot_open* {i_miss* i_walk_ans*} \
  i_fill_report* {i_fill_report* i_walk_done* i_inv*}]
dict for {mark inputs} $unit_registered_inputs {
  if {[llength [get_ports -quiet $mark]] > 0} {
    set_input_delay -clock core_clock -max [expr {0.15 * $clock_period}] [get_ports $inputs]
  }
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
