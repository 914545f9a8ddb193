[tasks]
stale
answer
grant
bound
late
cover

[options]
stale: mode bmc
stale: depth 84
answer: mode bmc
answer: depth 84
grant: mode bmc
grant: depth 76
bound: mode bmc
bound: depth 84
late: mode bmc
late: depth 120
cover: mode cover
cover: depth 60

[engines]
stale: abc &get -n; &scl; &put; dc2; &get -n; &scl; &put; scorr; dc2; &get -n; &scl; &put; bmc3
answer: abc &get -n; &scl; &put; dc2; &get -n; &scl; &put; scorr; dc2; &get -n; &scl; &put; bmc3
grant: abc &get -n; &scl; &put; dc2; &get -n; &scl; &put; scorr; dc2; &get -n; &scl; &put; bmc3
bound: abc &get -n; &scl; &put; dc2; &get -n; &scl; &put; scorr; dc2; &get -n; &scl; &put; bmc3
late: abc &get -n; &scl; &put; dc2; &get -n; &scl; &put; scorr; dc2; &get -n; &scl; &put; bmc3
cover: smtbmc yices

[script]
stale: read_slang -D TLB_STALE -G FETCH_PORTS=0 fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
answer: read_slang -D TLB_ANSWER -G FETCH_PORTS=0 fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
grant: read_slang -D TLB_GRANT fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
bound: read_slang -D TLB_BOUND -G FENCES=0 fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
late: read_slang -D TLB_LATE -G FETCH_PORTS=0 fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
cover: read_slang fakeram7_128x64.sv -f rtl/hs_tlb.f hs_tlb_formal.sv --top hs_tlb_formal
prep -top hs_tlb_formal
memory_map
setundef -zero -init

[files]
formal/fakeram7_128x64.sv
formal/hs_tlb_formal.sv
rtl
