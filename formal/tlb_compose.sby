[tasks]
prove
named
cover

[options]
prove: mode prove
prove: depth 8
named: mode prove
named: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
named: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang hs_tlb_compose_formal.sv --top hs_tlb_compose_formal
named: read_slang hs_tlb_compose_formal.sv --top hs_tlb_compose_formal -G NUM_PORTS=1 -G MSHRS=4 -G KEEP_ALL=1 -G IN_ORDER=1
cover: read_slang hs_tlb_compose_formal.sv --top hs_tlb_compose_formal -G NUM_PORTS=2 -G MSHRS=4 -G CAPACITY=8 -G KEEP_ALL=1
prep -top hs_tlb_compose_formal
setundef -zero -init

[files]
formal/hs_tlb_compose_formal.sv
