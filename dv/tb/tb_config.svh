class tb_config;
  int unsigned seed;
  int unsigned fill_latency        = 60;
  int unsigned fill_jitter         = 0;
  int unsigned home_req_ready_pct  = 100;
  int unsigned home_ready_pct      = 100;
  int unsigned home_stall_max      = 8;
  int unsigned fill_gap_pct        = 0;
  int unsigned snoop_permille      = 0;
  int unsigned snoop_rerequest_pct = 0;
  int unsigned agent_modify_pct    = 50;
  int unsigned req_rate_pct        = 100;
  int unsigned rsp_credit_pct      = 100;
  int unsigned rsp_starve_period   = 0;
  int unsigned rsp_starve_length   = 0;
  int unsigned watchdog            = 20000;
  int unsigned test_cycles         = 400000;
  int unsigned max_candidates      = 8192;
  int unsigned max_steps           = 400000;
  int unsigned max_late            = 64;
  int unsigned max_window          = 600;
  bit          trace;

  function void read_plusargs();
    void'($value$plusargs("FILL_LATENCY=%d", fill_latency));
    void'($value$plusargs("FILL_JITTER=%d", fill_jitter));
    void'($value$plusargs("HOME_REQ_READY_PCT=%d", home_req_ready_pct));
    void'($value$plusargs("HOME_READY_PCT=%d", home_ready_pct));
    void'($value$plusargs("FILL_GAP_PCT=%d", fill_gap_pct));
    void'($value$plusargs("SNOOP_PERMILLE=%d", snoop_permille));
    void'($value$plusargs("REQ_RATE_PCT=%d", req_rate_pct));
    void'($value$plusargs("RSP_CREDIT_PCT=%d", rsp_credit_pct));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("TEST_CYCLES=%d", test_cycles));
    void'($value$plusargs("MAX_LATE=%d", max_late));
    void'($value$plusargs("MAX_WINDOW=%d", max_window));
    trace = $test$plusargs("TRACE");
  endfunction
endclass
