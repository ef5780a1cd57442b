class home_config;
  int unsigned seed;

  // traffic
  int unsigned agents = 8;
  int unsigned lines = 64;
  longint unsigned line_base = 64'h100_0000;
  int unsigned line_stride = 1;
  int unsigned requests = 2000;
  int unsigned cache_lines = 16;
  int unsigned max_outstanding = 4;
  int unsigned req_pct = 20;
  int unsigned read_own_pct = 50;
  int unsigned write_pct = 20;
  int unsigned evict_pct = 3;
  int unsigned keep_pct = 50;
  int unsigned crossing_pct = 0;
  bit always_dirty;

  // delays and backpressure of the agents and the fabric
  int unsigned snoop_delay_max = 6;
  int unsigned ack_delay_max = 6;
  int unsigned wb_delay_max = 4;
  int unsigned deliver_delay_max = 3;
  int unsigned queue_depth = 4;
  int unsigned fill_ready_pct = 100;
  int unsigned snp_ready_pct = 100;
  int unsigned gap_pct = 0;
  int unsigned mem_ready_pct = 100;

  // limits
  int unsigned watchdog = 20000;
  int unsigned snoop_ready_limit = 64;
  longint unsigned test_cycles = 2000000;
  bit trace;

  function void read_plusargs();
    void'($value$plusargs("AGENTS=%d", agents));
    void'($value$plusargs("LINES=%d", lines));
    void'($value$plusargs("LINE_STRIDE=%d", line_stride));
    void'($value$plusargs("REQUESTS=%d", requests));
    void'($value$plusargs("CACHE_LINES=%d", cache_lines));
    void'($value$plusargs("MAX_OUTSTANDING=%d", max_outstanding));
    void'($value$plusargs("REQ_PCT=%d", req_pct));
    void'($value$plusargs("READ_OWN_PCT=%d", read_own_pct));
    void'($value$plusargs("WRITE_PCT=%d", write_pct));
    void'($value$plusargs("EVICT_PCT=%d", evict_pct));
    void'($value$plusargs("KEEP_PCT=%d", keep_pct));
    void'($value$plusargs("CROSSING_PCT=%d", crossing_pct));
    void'($value$plusargs("SNOOP_DELAY_MAX=%d", snoop_delay_max));
    void'($value$plusargs("ACK_DELAY_MAX=%d", ack_delay_max));
    void'($value$plusargs("WB_DELAY_MAX=%d", wb_delay_max));
    void'($value$plusargs("DELIVER_DELAY_MAX=%d", deliver_delay_max));
    void'($value$plusargs("QUEUE_DEPTH=%d", queue_depth));
    void'($value$plusargs("FILL_READY_PCT=%d", fill_ready_pct));
    void'($value$plusargs("SNP_READY_PCT=%d", snp_ready_pct));
    void'($value$plusargs("GAP_PCT=%d", gap_pct));
    void'($value$plusargs("MEM_READY_PCT=%d", mem_ready_pct));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("SNOOP_READY_LIMIT=%d", snoop_ready_limit));
    void'($value$plusargs("TEST_CYCLES=%d", test_cycles));
    always_dirty = $test$plusargs("ALWAYS_DIRTY");
    trace = $test$plusargs("TRACE");
  endfunction

  // every channel of the agents and the fabric slowed at random, and snoops cross write-backs
  function void backpressure();
    crossing_pct = 20;
    fill_ready_pct = 70;
    snp_ready_pct = 70;
    gap_pct = 30;
    snoop_delay_max = 20;
    ack_delay_max = 20;
    wb_delay_max = 12;
    deliver_delay_max = 8;
    queue_depth = 2;
    mem_ready_pct = 80;
  endfunction
endclass
