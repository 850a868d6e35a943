typedef enum int {
  CovOneByteEntry,
  CovBurstSplit4k,
  CovTmTargetQueued,
  CovTmTargetSent,
  CovTmTargetMidData,
  CovTmTargetGrantsHeld,
  CovTmTargetAnswered,
  CovEventCount
} tb_cov_e;

// Events that only the testbench sees are counted here, and the coverage
// build scores each count that moves as a cover point.
int unsigned g_cov_events[CovEventCount];

function automatic void cover_event(tb_cov_e event_id);
  g_cov_events[event_id]++;
endfunction
