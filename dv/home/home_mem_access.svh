// backdoor of the memory model, implemented where the instance is visible
virtual class home_mem_access;
  pure virtual function line_data_t initial_line(line_t line);
  pure virtual function line_data_t peek(line_t line);
  pure virtual function void poke(line_t line, line_data_t data);
  pure virtual function longint last_write_cycle(line_t line);
  pure virtual function longint reads();
  pure virtual function longint writes();
  pure virtual function int unsigned outstanding();
  pure virtual function int unsigned errors();
  pure virtual function int unsigned read_latency();
  pure virtual function void set_latency(int unsigned read_cycles, int unsigned write_cycles);
  pure virtual function void set_ready(int unsigned read_pct, int unsigned write_pct);
endclass
