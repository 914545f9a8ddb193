set ideal_clock 1
source [file join [file dirname [info script]] constraints.sdc]

# RESET
# The reset reaches every register and gets its buffer tree only at placement,
# so synthesis leaves it untimed and layout times it with the other ports.
unset_input_delay -clock core_clock [get_ports i_rst_n]
