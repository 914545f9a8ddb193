-- As bank, with a fill in the broadcast cycle checked against the registered epoch.
-- expect: invariant "no visible entry older than a completed fence" failed
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: false;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
  BANK_HISTORY: 2;
  AGE_LIMIT: 2;
  FENCE_SET: 0;
  HISTORY_COVER_BYPASS: false;
