-f rtl/hs_tlb.f
-GNUM_CORES=2
-GNUM_BANKS=2
-GNUM_WALKERS=2
