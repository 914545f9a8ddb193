-- One cluster, leaf writes and a G-stage remap of the table page, address fences and HFENCE.GVMA, one reset.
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
  ALLOW_WIDE: false;
  ALLOW_GVMA: true;
  LOOKUPS: true;
  WRITE_LEAF: true;
  WRITE_NONLEAF: false;
  WRITE_GSTAGE: true;
  RESET_LOCAL: true;
  RESET_FAR: false;
  MSHRS: 1;
  LOOKUP_PAGES: 2;
  OUTSIDE_PAGES: 0;
  FAULTS: false;
  FAULT_PAGE_ONLY: false;
