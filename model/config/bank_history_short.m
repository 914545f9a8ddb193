-- As bank, with a history shorter than the oldest fill the age limit lets through.
-- expect: fill older than the bank history at its check
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: true;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
  BANK_HISTORY: 1;
  AGE_LIMIT: 2;
  FENCE_SET: 0;
  HISTORY_COVER_BYPASS: false;
