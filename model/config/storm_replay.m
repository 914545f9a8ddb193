-- As storm, with a walk replayed by every address fence before its leaf.
-- expect: liveness property "every miss is answered" violated
const
  FENCE_CORES: 2;
  MAX_FENCES: 1;
  FAR_FENCES: 0;
  MAX_RESETS: 0;
  ACKS_DIE_AT_RESET: true;
  SUPPRESS: false;
  RESYNC: true;
  OLD_SNOOP: true;
  STORM: true;
  XC_ENABLE: false;
  ALLOW_ADDR: true;
  ALLOW_WIDE: false;
  ALLOW_GVMA: false;
  LOOKUPS: true;
  WRITE_LEAF: false;
  WRITE_NONLEAF: false;
  WRITE_GSTAGE: false;
  RESET_LOCAL: false;
  RESET_FAR: false;
  MSHRS: 1;
  LOOKUP_PAGES: 1;
  OUTSIDE_PAGES: 0;
  FAULTS: false;
  FAULT_PAGE_ONLY: false;
