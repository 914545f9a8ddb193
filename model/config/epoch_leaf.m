-- One cluster, leaf and non-leaf writes with address and wide fences, one reset.
-- expect: No error found.
const
  FENCE_CORES: 1;
  MAX_FENCES: 2;
  FAR_FENCES: 0;
  MAX_RESETS: 1;
  ACKS_DIE_AT_RESET: true;
  SUPPRESS: false;
  RESYNC: true;
  OLD_SNOOP: false;
  STORM: false;
  XC_ENABLE: false;
  ALLOW_ADDR: true;
  ALLOW_WIDE: true;
  ALLOW_GVMA: false;
  LOOKUPS: true;
  WRITE_LEAF: true;
  WRITE_NONLEAF: true;
  WRITE_GSTAGE: false;
  RESET_LOCAL: true;
  RESET_FAR: false;
  MSHRS: 1;
  LOOKUP_PAGES: 2;
  OUTSIDE_PAGES: 0;
  FAULTS: false;
  FAULT_PAGE_ONLY: false;
