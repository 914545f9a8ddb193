-- As bank, with a fill in the broadcast cycle checked against the registered epoch.
-- expect: invariant "no visible entry older than a completed fence" failed
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: false;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
