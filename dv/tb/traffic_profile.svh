class traffic_profile;
  line_t              lines      [$];
  bit          [15:0] opcodes         = 16'h0002;
  int unsigned        words           = 4;
  int unsigned        nr_pct          = 0;
  int unsigned        quad_pct        = 50;
  int unsigned        word_pct        = 50;
  int unsigned        error_pct       = 0;
  int unsigned        cas_hit_pct     = 50;
  int                 offset          = -1;
endclass
