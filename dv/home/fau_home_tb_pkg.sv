package fau_home_tb_pkg;
  import fau_home_pkg::*;

  typedef bit [HOME_LINE_W-1:0] line_t;
  typedef bit [511:0] line_data_t;

  `include "home_tb_report.svh"
  `include "home_tb_config.svh"
  `include "home_mem_access.svh"
  `include "home_messages.svh"
  `include "home_agent.svh"
  `include "home_reference.svh"
  `include "home_env.svh"
  `include "home_tests.svh"
endpackage
