-- As bank, with a hit in the broadcast cycle stamped with the incoming epoch.
-- expect: L1 filled with a translation older than a completed fence
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: true;
  ANSWER_EPOCH_BYPASS: true;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
  BANK_HISTORY: 2;
  AGE_LIMIT: 2;
  FENCE_SET: 0;
  HISTORY_COVER_BYPASS: false;
