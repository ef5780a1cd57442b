class home_line;
  line_t line;
  int    state;
  bit    fill_done;
  bit    req_pending;
  bit    req_parked;
  int    req_trk;
  int    acks_owed;
  bit    snoop_missed;
endclass
