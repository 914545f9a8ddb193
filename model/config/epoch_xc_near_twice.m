-- As epoch_xc_near with two near resets, acknowledges in flight lost at the near reset and withdrawn requests left unanswered.
-- expect: No error found.
const
  FENCE_CORES: 2;
  MAX_FENCES: 1;
  FAR_FENCES: 1;
  MAX_RESETS: 2;
  ACKS_DIE_AT_RESET: true;
  SUPPRESS: true;
  RESYNC: true;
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
  RESET_FAR: false;
  MSHRS: 1;
  LOOKUP_PAGES: 2;
  OUTSIDE_PAGES: 0;
  FAULTS: false;
  FAULT_PAGE_ONLY: false;
