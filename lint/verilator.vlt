`verilator_config

// The top's size parameters default to the package constants of the same
// name, which they hide on purpose so that a build can override them.
lint_off -rule VARHIDDEN -file "rtl/hs_tlb.sv"
