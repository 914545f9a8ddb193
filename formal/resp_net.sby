[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang hs_pkg.sv hs_first_one.sv hs_resp_net.sv hs_resp_net_formal.sv --top hs_resp_net_formal
prep -top hs_resp_net_formal

[files]
rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_resp_net.sv
formal/hs_resp_net_formal.sv
