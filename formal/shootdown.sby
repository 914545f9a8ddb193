[tasks]
prove
bound
cover

[options]
prove: mode prove
bound: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bound: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_formal.sv --top hs_shootdown_formal
bound: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_formal.sv --top hs_shootdown_formal -G BOUNDED=1 -G NUM_BANKS=1
cover: read_slang hs_pkg.sv hs_first_one.sv hs_shootdown.sv hs_shootdown_formal.sv --top hs_shootdown_formal
prep -top hs_shootdown_formal

[files]
rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_shootdown.sv
formal/hs_shootdown_formal.sv
formal/hs_shootdown_dut.svh
