# CLOCK
# 600 MHz core clock, in the picoseconds of the ASAP7 libraries
set clock_period 1667
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT DELAYS
# The cores, the fence bus and the memory side register both ends, and the
# logic outside the block gets 0.30 of the period (500 ps) on each side of a
# port at most: inputs arrive by then after the clock edge, and outputs are
# needed by then before the next edge (the interface specification, clock and
# reset, gives this budget).
# The budgets count from the clock edge at the registers on both sides, which
# the chip's clock tree aligns. Once layout has built the block's tree, ports
# are timed from the clock at one register of the block, the first that the
# timer lists. Timed from the clock input, every input would need hold
# buffers as long as the tree's insertion delay. Synthesis has an ideal
# clock, where the two are the same.
set port_clock [list -clock core_clock]
if {![info exists ideal_clock]} {
  lappend port_clock -reference_pin [lindex [all_registers -clock_pins] 0]
}
set data_inputs [all_inputs -no_clocks]
set_input_delay {*}$port_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay {*}$port_clock -min 40 $data_inputs
set_output_delay {*}$port_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay {*}$port_clock -min -20 [all_outputs]

# UNITS ALONE
# Inside the block some unit inputs come straight from a register of another
# unit. A run of such a unit alone gives those inputs a register's
# clock-to-output time and a wire across the block (15 % of the period) in
# place of the block's port delay, so that it times the paths the block has.
# The scheduler's L1 miss ports and the tracker's walk answer come from
# registers. The banks' slot offer (i_slot_open_next) does not, and takes
# its split below. The tracker's fill reports, walk results and broadcasts
# come from registers of the banks, the walker pool and the shootdown engine.
# The whole-block and small-top runs have none of these ports and are not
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
    set_input_delay {*}$port_clock -max [expr {0.15 * $clock_period}] [get_ports $inputs]
  }
}

# COMBINATIONAL SIGNALS BETWEEN UNITS
# These unit outputs are formed by logic in the cycle, from registers of the
# producing unit and, for most of them, from its inputs, and the consuming
# unit takes them through logic into its own registers in the same cycle.
# Each has one split of the period, the producer's share from the clock edge
# until the signal reaches the consumer, wires included, and the consumer's
# share for the rest. A run of the producer alone gives the output the
# consumer's share as output delay, a run of the consumer alone gives the
# input the producer's share as input delay, so the two runs add up to one
# period. The interface specification lists the same signals and splits,
# and what each is formed from.
# Every other signal between units leaves a register, at most through the
# reset's AND gate, and keeps the treatment above.
# A unit is known by a port that only it has.
set unit_marks [dict create \
  sched i_slot_open_next* \
  bank o_slot_open_next* \
  tracker i_fill_report* \
  walkers i_beat* \
  axi o_beat*]
# producer, its outputs, consumer, its inputs, producer's share of the period
set unit_combinational_signals {
  {bank    o_slot_open_next*  sched   i_slot_open_next*  0.80}
  {sched   o_walk_ans_ready*  tracker i_walk_ans_ready*  0.30}
  {bank    o_miss_valid*      tracker i_miss_valid*      0.30}
  {bank    o_miss             tracker i_miss             0.50}
  {tracker o_miss_ready*      bank    i_miss_ready*      0.65}
  {walkers o_walk_req_ready*  tracker i_walk_req_ready*  0.40}
  {axi     o_rd_ready*        walkers i_rd_ready*        0.52}
}
foreach signal $unit_combinational_signals {
  lassign $signal producer outputs consumer inputs share
  if {[llength [get_ports -quiet [dict get $unit_marks $producer]]] > 0} {
    set_output_delay {*}$port_clock -max [expr {(1.0 - $share) * $clock_period}] [get_ports $outputs]
  }
  if {[llength [get_ports -quiet [dict get $unit_marks $consumer]]] > 0} {
    set_input_delay {*}$port_clock -max [expr {$share * $clock_period}] [get_ports $inputs]
  }
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
