module fau_home_mem_model
  import fau_home_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            home_mem_rd_valid,
    input  home_mem_rd_t    home_mem_rd,
    output logic            mem_home_rd_ready,
    output logic            mem_home_rdata_valid,
    output home_mem_rdata_t mem_home_rdata,
    input  logic            home_mem_rdata_ready,
    input  logic            home_mem_wr_valid,
    input  home_mem_wr_t    home_mem_wr,
    output logic            mem_home_wr_ready,
    output logic            mem_home_wrsp_valid,
    output home_mem_wrsp_t  mem_home_wrsp,
    input  logic            home_mem_wrsp_ready
);

  typedef struct {
    logic [HOME_MEM_ID_W-1:0] id;
    logic [HOME_LINE_W-1:0]   line;
    logic [511:0]             data;
    longint                   due;
    bit                       beat;
  } read_job_t;

  typedef struct {
    logic [HOME_MEM_ID_W-1:0] id;
    logic [HOME_LINE_W-1:0]   line;
    longint                   due;
  } write_job_t;

  // knobs, set by plusargs and changeable by a testbench at run time
  int unsigned read_latency = 40;
  int unsigned write_latency = 40;
  // when set, each write's latency is drawn from this value up to write_latency
  int unsigned write_latency_min = 0;
  bit in_order = 0;
  int unsigned rd_ready_pct = 100;
  int unsigned wr_ready_pct = 100;

  // statistics
  longint cycle;
  longint reads;
  longint writes;
  int unsigned errors;

  logic [511:0] store[logic [HOME_LINE_W-1:0]];
  longint last_write[logic [HOME_LINE_W-1:0]];

  read_job_t read_jobs[$];
  write_job_t write_jobs[$];
  int read_current;
  int write_current;

  // write beat 0 waiting for its beat 1
  bit write_open;
  logic [HOME_MEM_ID_W-1:0] write_open_id;
  logic [HOME_LINE_W-1:0] write_open_line;
  logic [255:0] write_open_data;

  // lines with a write between its first beat and its response
  int writes_in_flight[logic [HOME_LINE_W-1:0]];
  bit write_id_busy[HOME_WRITES];
  bit read_id_busy[1 << HOME_MEM_ID_W];

  // previous cycle of the home's outputs, for the hold rule
  logic prev_rd_valid;
  logic prev_rd_ready;
  home_mem_rd_t prev_rd;
  logic prev_wr_valid;
  logic prev_wr_ready;
  home_mem_wr_t prev_wr;

  initial begin
    int unsigned pct;
    void'($value$plusargs("MEM_READ_LATENCY=%d", read_latency));
    void'($value$plusargs("MEM_WRITE_LATENCY=%d", write_latency));
    void'($value$plusargs("MEM_WRITE_LATENCY_MIN=%d", write_latency_min));
    if ($value$plusargs("MEM_READY_PCT=%d", pct)) begin
      rd_ready_pct = pct;
      wr_ready_pct = pct;
    end
    void'($value$plusargs("MEM_RD_READY_PCT=%d", rd_ready_pct));
    void'($value$plusargs("MEM_WR_READY_PCT=%d", wr_ready_pct));
    in_order = $test$plusargs("MEM_IN_ORDER");
  end

  function automatic logic [63:0] mix64(logic [63:0] x);
    x = x + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // Memory that was never written holds, in bits 64i+63 to 64i, the splitmix64 finalizer of
  // line * 8 + i. Any testbench can predict it from the line address alone.
  function automatic logic [511:0] initial_line(logic [41:0] line);
    logic [511:0] value;
    for (int i = 0; i < 8; i++) value[64*i+:64] = mix64({19'd0, line, 3'(i)});
    return value;
  endfunction

  function automatic logic [511:0] peek(logic [41:0] line);
    return store.exists(line) ? store[line] : initial_line(line);
  endfunction

  function automatic void poke(logic [41:0] line, logic [511:0] data);
    store[line] = data;
  endfunction

  // cycle of the last write of the line taken from the home, -1 if never written
  function automatic longint last_write_cycle(logic [41:0] line);
    return last_write.exists(line) ? last_write[line] : -1;
  endfunction

  function automatic int unsigned outstanding_writes();
    return write_jobs.size() + int'(write_open);
  endfunction

  function automatic int unsigned outstanding_reads();
    return read_jobs.size();
  endfunction

  function automatic void error(string message);
    errors++;
    $display("ERROR @%0d memory: %s", cycle, message);
  endfunction

  // pick the job to present next, the oldest due one in order or any due one otherwise
  function automatic int pick_read();
    int due[$];
    foreach (read_jobs[i]) begin
      if (read_jobs[i].due <= cycle) begin
        if (in_order) return i;
        due.push_back(i);
      end
    end
    if (due.size() == 0) return -1;
    return due[$urandom_range(due.size()-1)];
  endfunction

  function automatic int pick_write();
    int due[$];
    foreach (write_jobs[i]) begin
      if (write_jobs[i].due <= cycle) begin
        if (in_order) return i;
        due.push_back(i);
      end
    end
    if (due.size() == 0) return -1;
    return due[$urandom_range(due.size()-1)];
  endfunction

  function automatic void check_hold();
    if (prev_rd_valid && !prev_rd_ready && (!home_mem_rd_valid || home_mem_rd != prev_rd))
      error($sformatf("read of line %h withdrawn or changed before it was taken", prev_rd.line));
    if (prev_wr_valid && !prev_wr_ready && (!home_mem_wr_valid || home_mem_wr != prev_wr))
      error($sformatf("write beat of line %h withdrawn or changed before it was taken",
                      prev_wr.line));
  endfunction

  function automatic void take_read();
    read_job_t job;
    if (int'(home_mem_rd.id) >= HOME_LTE)
      error($sformatf("read id %0d out of range", home_mem_rd.id));
    if (read_id_busy[home_mem_rd.id])
      error($sformatf("read id %0d reused while its read is outstanding", home_mem_rd.id));
    if (writes_in_flight.exists(home_mem_rd.line))
      error($sformatf("read of line %h while a write of it is outstanding", home_mem_rd.line));
    read_id_busy[home_mem_rd.id] = 1;
    job.id = home_mem_rd.id;
    job.line = home_mem_rd.line;
    job.data = peek(home_mem_rd.line);
    job.due = cycle + longint'(read_latency) - 1;
    job.beat = 0;
    read_jobs.push_back(job);
    reads++;
  endfunction

  // no draw unless a lower bound is set, to keep the random sequence of other runs
  function automatic int unsigned pick_write_latency();
    if (write_latency_min == 0 || write_latency_min >= write_latency) return write_latency;
    return $urandom_range(write_latency, write_latency_min);
  endfunction

  function automatic void take_write_beat();
    if (!write_open) begin
      if (home_mem_wr.beat != 1'b0) begin
        error($sformatf("write beat 1 of line %h without beat 0", home_mem_wr.line));
        return;
      end
      if (int'(home_mem_wr.id) >= HOME_WRITES)
        error($sformatf("write id %0d out of range", home_mem_wr.id));
      else if (write_id_busy[HOME_WRITE_W'(home_mem_wr.id)])
        error($sformatf("write id %0d reused while its write is outstanding", home_mem_wr.id));
      if (outstanding_writes() >= HOME_WRITES)
        error($sformatf("more than %0d writes outstanding", HOME_WRITES));
      write_open = 1;
      write_open_id = home_mem_wr.id;
      write_open_line = home_mem_wr.line;
      write_open_data = home_mem_wr.data;
      if (writes_in_flight.exists(home_mem_wr.line)) writes_in_flight[home_mem_wr.line]++;
      else writes_in_flight[home_mem_wr.line] = 1;
      return;
    end

    if (home_mem_wr.beat != 1'b1 || home_mem_wr.id != write_open_id
        || home_mem_wr.line != write_open_line) begin
      error($sformatf("write beat 0 of id %0d line %h not followed by its beat 1 (id %0d line %h beat %0d)",
                      write_open_id, write_open_line, home_mem_wr.id, home_mem_wr.line,
                      home_mem_wr.beat));
    end
    begin
      write_job_t job;
      job.id = write_open_id;
      job.line = write_open_line;
      job.due = cycle + longint'(pick_write_latency()) - 1;
      write_jobs.push_back(job);
      if (int'(write_open_id) < HOME_WRITES) write_id_busy[HOME_WRITE_W'(write_open_id)] = 1;
      store[write_open_line] = {home_mem_wr.data, write_open_data};
      last_write[write_open_line] = cycle;
      writes++;
    end
    write_open = 0;
  endfunction

  function automatic void clear();
    read_jobs.delete();
    write_jobs.delete();
    writes_in_flight.delete();
    foreach (write_id_busy[i]) write_id_busy[i] = 0;
    foreach (read_id_busy[i]) read_id_busy[i] = 0;
    read_current = -1;
    write_current = -1;
    write_open = 0;
    prev_rd_valid = 0;
    prev_wr_valid = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      mem_home_rd_ready <= 1'b0;
      mem_home_wr_ready <= 1'b0;
      mem_home_rdata_valid <= 1'b0;
      mem_home_rdata <= '0;
      mem_home_wrsp_valid <= 1'b0;
      mem_home_wrsp <= '0;
    end else begin
      cycle++;
      check_hold();

      // transfers of the cycle that ends here
      if (mem_home_rdata_valid && home_mem_rdata_ready) begin
        if (read_jobs[read_current].beat) begin
          read_id_busy[read_jobs[read_current].id] = 0;
          read_jobs.delete(read_current);
        end else begin
          read_jobs[read_current].beat = 1;
        end
        read_current = -1;
      end
      if (mem_home_wrsp_valid && home_mem_wrsp_ready) begin
        write_job_t done;
        done = write_jobs[write_current];
        if (int'(done.id) < HOME_WRITES) write_id_busy[HOME_WRITE_W'(done.id)] = 0;
        if (writes_in_flight[done.line] > 1) writes_in_flight[done.line]--;
        else writes_in_flight.delete(done.line);
        write_jobs.delete(write_current);
        write_current = -1;
      end
      if (home_mem_rd_valid && mem_home_rd_ready) take_read();
      if (home_mem_wr_valid && mem_home_wr_ready) take_write_beat();

      prev_rd_valid = home_mem_rd_valid;
      prev_rd_ready = mem_home_rd_ready;
      prev_rd = home_mem_rd;
      prev_wr_valid = home_mem_wr_valid;
      prev_wr_ready = mem_home_wr_ready;
      prev_wr = home_mem_wr;

      // next beats, each held until taken
      if (read_current < 0) read_current = pick_read();
      if (read_current >= 0) begin
        mem_home_rdata_valid <= 1'b1;
        mem_home_rdata.id <= read_jobs[read_current].id;
        mem_home_rdata.beat <= read_jobs[read_current].beat;
        mem_home_rdata.data <= read_jobs[read_current].beat ? read_jobs[read_current].data[511:256]
                                                              : read_jobs[read_current].data[255:0];
      end else begin
        mem_home_rdata_valid <= 1'b0;
      end
      if (write_current < 0) write_current = pick_write();
      if (write_current >= 0) begin
        mem_home_wrsp_valid <= 1'b1;
        mem_home_wrsp.id <= write_jobs[write_current].id;
      end else begin
        mem_home_wrsp_valid <= 1'b0;
      end

      mem_home_rd_ready <= $urandom_range(99) < rd_ready_pct;
      mem_home_wr_ready <= $urandom_range(99) < wr_ready_pct;
    end
  end

endmodule
