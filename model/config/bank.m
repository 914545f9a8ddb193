-- Fill checked against the incoming epoch, answers stamped with the registered epoch, the V=1 fences only.
-- expect: No error found.
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: true;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
  BANK_HISTORY: 2;
  AGE_LIMIT: 2;
  FENCE_SET: 1;
  HISTORY_COVER_BYPASS: false;
