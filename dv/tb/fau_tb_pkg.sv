package fau_tb_pkg;
  import fau_pkg::*;

  typedef bit [LINE_W-1:0] line_t;
  typedef bit [511:0] line_data_t;

  // splitmix64 finalizer
  function automatic bit [63:0] mix64(bit [63:0] x);
    x = x + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  function automatic bit [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int size_bytes(fau_size_e size);
    case (size)
      SZ_W:    return 4;
      SZ_D:    return 8;
      default: return 16;
    endcase
  endfunction

  function automatic bit [127:0] size_mask(fau_size_e size);
    case (size)
      SZ_W:    return 128'hffff_ffff;
      SZ_D:    return {64'd0, {64{1'b1}}};
      default: return {128{1'b1}};
    endcase
  endfunction

  function automatic bit [127:0] read_operand(line_data_t data, int offset, int nbytes);
    bit [127:0] value = '0;
    for (int i = 0; i < nbytes; i++) value[i*8+:8] = data[(offset+i)*8+:8];
    return value;
  endfunction

  function automatic line_data_t write_operand(line_data_t data, int offset, int nbytes,
                                               bit [127:0] value);
    for (int i = 0; i < nbytes; i++) data[(offset+i)*8+:8] = value[i*8+:8];
    return data;
  endfunction

  `include "tb_report.svh"
  `include "tb_config.svh"
  `include "tb_op.svh"
  `include "line_cand.svh"
  `include "line_model.svh"
  `include "fau_scoreboard.svh"
  `include "home_line.svh"
  `include "home_model.svh"
  `include "traffic_profile.svh"
  `include "requester.svh"
  `include "fau_env.svh"
  `include "fau_tests.svh"
endpackage
