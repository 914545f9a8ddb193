-- As bank, with an older fill kept without checking the broadcasts since its epoch.
-- expect: invariant "no visible entry older than a completed fence" failed
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: true;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
  BANK_HISTORY: 2;
  AGE_LIMIT: 2;
  FENCE_SET: 0;
  HISTORY_COVER_BYPASS: true;
