-- As bank, with sweeps and the V=0 address fence only, one broadcast of history and an age limit of one.
-- expect: No error found.
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: true;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
  BANK_HISTORY: 1;
  AGE_LIMIT: 1;
  FENCE_SET: 2;
  HISTORY_COVER_BYPASS: false;
