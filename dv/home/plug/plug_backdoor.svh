// memory model access, implemented in the testbench top where the instance is visible
virtual class plug_backdoor;
  pure virtual function line_data_t initial_line(line_t line);
  pure virtual function line_data_t peek(line_t line);
  pure virtual function void poke(line_t line, line_data_t data);
  pure virtual function int unsigned outstanding_writes();
endclass
