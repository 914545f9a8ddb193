-- As epoch_xc_resync_only, with the toggle bit alone after a reset.
-- expect: fence done before the far end finished it
const
  FENCE_CORES: 2;
  MAX_FENCES: 1;
  FAR_FENCES: 1;
  MAX_RESETS: 1;
  ACKS_DIE_AT_RESET: false;
  SUPPRESS: false;
  RESYNC: false;
  OLD_SNOOP: false;
  STORM: false;
  XC_ENABLE: true;
  ALLOW_ADDR: false;
  ALLOW_WIDE: true;
  ALLOW_GVMA: false;
  LOOKUPS: false;
  WRITE_LEAF: false;
  WRITE_NONLEAF: false;
  WRITE_GSTAGE: false;
  RESET_LOCAL: true;
  RESET_FAR: true;
  MSHRS: 1;
  LOOKUP_PAGES: 2;
  OUTSIDE_PAGES: 0;
  FAULTS: false;
  FAULT_PAGE_ONLY: false;
