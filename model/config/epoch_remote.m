-- Far-end fences against local lookups, walks and leaf writes, no local fences, no reset, withdrawn requests left unanswered.
-- expect: No error found.
const
  FENCE_CORES: 0;
  MAX_FENCES: 1;
  FAR_FENCES: 1;
  MAX_RESETS: 0;
  ACKS_DIE_AT_RESET: true;
  SUPPRESS: true;
  RESYNC: true;
  OLD_SNOOP: false;
  STORM: false;
  XC_ENABLE: true;
  ALLOW_ADDR: true;
  ALLOW_WIDE: true;
  ALLOW_GVMA: true;
  LOOKUPS: true;
  WRITE_LEAF: true;
  WRITE_NONLEAF: false;
  WRITE_GSTAGE: false;
  RESET_LOCAL: false;
  RESET_FAR: false;
  MSHRS: 1;
  LOOKUP_PAGES: 2;
  OUTSIDE_PAGES: 0;
  FAULTS: false;
  FAULT_PAGE_ONLY: false;
