-f rtl/hs_tlb.f
-GNUM_CORES=2
-GNUM_BANKS=2
-GNUM_WALKERS=2
-GTRACKER_ENTRIES=8
-GPENDING_DEPTH=8
