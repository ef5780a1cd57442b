package fau_home_plug_pkg;
  import fau_pkg::*;
  import fau_home_pkg::*;
  import fau_tb_pkg::line_t;
  import fau_tb_pkg::line_data_t;
  import fau_tb_pkg::mix64;
  import fau_tb_pkg::rand64;
  import fau_tb_pkg::size_bytes;
  import fau_tb_pkg::size_mask;
  import fau_tb_pkg::read_operand;
  import fau_tb_pkg::write_operand;

  // the FAU's own testbench classes, with the real home node in place of its home model
  `include "tb_report.svh"
  `include "tb_config.svh"
  `include "tb_op.svh"
  `include "line_cand.svh"
  `include "line_model.svh"
  `include "fau_scoreboard.svh"
  `include "plug_backdoor.svh"
  `include "plug_agent.svh"
  `include "plug_home.svh"
  `include "traffic_profile.svh"
  `include "requester.svh"
  `include "fau_env.svh"
  `include "plug_tests.svh"
endpackage
