-- Fill checked against the incoming epoch, answers stamped with the registered epoch.
-- expect: No error found.
const
  MAX_FENCES: 2;
  FILL_CHECK_BYPASS: true;
  ANSWER_EPOCH_BYPASS: false;
  FILTER_BYPASS: false;
  CLEAR_WINS: false;
