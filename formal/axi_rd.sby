[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang hs_pkg.sv hs_axi_rd.sv hs_axi_rd_formal.sv --top hs_axi_rd_formal
prep -top hs_axi_rd_formal

[files]
rtl/hs_pkg.sv
rtl/hs_axi_rd.sv
formal/hs_axi_rd_formal.sv
