[tasks]
prove
bound
cover

[options]
prove: mode prove
bound: mode prove
bound: depth 28
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bound: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_formal.sv --top hs_shootdown_formal
bound: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_formal.sv --top hs_shootdown_formal -G BOUNDED=1
cover: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_formal.sv --top hs_shootdown_formal
prep -top hs_shootdown_formal

[files]
rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_shootdown.sv
formal/hs_shootdown_formal.sv
formal/hs_shootdown_dut.svh
formal/hs_shootdown_inputs.svh
