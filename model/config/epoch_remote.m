-- Far-end fences against local lookups and walks, no local fences.
-- expect: No error found.
const
  FENCE_CORES: 1;
  MAX_FENCES: 0;
  FAR_FENCES: 1;
  MAX_RESETS: 1;
  ACKS_DIE_AT_RESET: true;
  SUPPRESS: false;
  RESYNC: true;
  OLD_SNOOP: false;
  STORM: false;
  XC_ENABLE: true;
  ALLOW_ADDR: true;
  ALLOW_WIDE: true;
  ALLOW_GVMA: true;
  LOOKUPS: true;
  WRITE_LEAF: true;
  WRITE_NONLEAF: true;
  WRITE_GSTAGE: true;
  RESET_LOCAL: true;
  RESET_FAR: false;
