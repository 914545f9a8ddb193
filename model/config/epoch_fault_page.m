-- As epoch_fault, with a fault covered only by an address fence of its own page.
-- expect: answer older than a completed fence
const
  FENCE_CORES: 1;
  MAX_FENCES: 3;
  FAR_FENCES: 0;
  MAX_RESETS: 0;
  ACKS_DIE_AT_RESET: true;
  SUPPRESS: false;
  RESYNC: true;
  OLD_SNOOP: false;
  STORM: false;
  XC_ENABLE: false;
  ALLOW_ADDR: true;
  ALLOW_WIDE: false;
  ALLOW_GVMA: false;
  LOOKUPS: true;
  WRITE_LEAF: false;
  WRITE_NONLEAF: true;
  WRITE_GSTAGE: false;
  RESET_LOCAL: false;
  RESET_FAR: false;
  MSHRS: 2;
  LOOKUP_PAGES: 1;
  OUTSIDE_PAGES: 1;
  FAULTS: true;
  FAULT_PAGE_ONLY: true;
