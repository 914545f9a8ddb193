[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 60
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
prep -top hs_tlb_formal

[files]
formal/fakeram7_128x64.sv
formal/hs_tlb_formal.sv
rtl
