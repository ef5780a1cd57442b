module fau_agent_snoop
  import fau_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ready,
    input logic           home_fau_req_ready,
    input logic           home_fau_ack_ready,
    input logic           home_fau_fill_valid,
    input fau_fill_t      home_fau_fill,
    input logic           home_fau_wb_ready,
    input logic           home_fau_snp_valid,
    input logic           home_fau_snprsp_ready,
    input fau_snp_t       home_fau_snp,
    input logic           sched_agent_readown_valid,
    input fau_readown_t   sched_agent_readown,
    input logic           sched_agent_compack_valid,
    input fau_compack_t   sched_agent_compack,
    input logic           sched_agent_snoop_ready,
    input logic           sched_agent_snoop_res_valid,
    input fau_snp_res_e   sched_agent_snoop_res,
    input logic           store_agent_fill_ready,
    input logic           store_agent_wb_valid,
    input fau_wb_t        store_agent_wb,
    input logic           store_agent_snp_valid,
    input fau_line_beat_t store_agent_snp
);

  localparam int unsigned OWN_W = 8;
  localparam int unsigned OWN_BOUND = 4;

  logic                        fau_home_req_valid;
  fau_home_req_t               fau_home_req;
  logic                        fau_home_ack_valid;
  logic           [LINE_W-1:0] fau_home_ack_line;
  logic                        fau_home_fill_ready;
  logic                        fau_home_wb_valid;
  fau_wb_t                     fau_home_wb;
  logic                        fau_home_snp_ready;
  logic                        fau_home_snprsp_valid;
  fau_snprsp_t                 fau_home_snprsp;
  logic                        agent_sched_readown_ready;
  logic                        agent_sched_compack_ready;
  logic                        agent_sched_ack_done_valid;
  logic           [ LTE_W-1:0] agent_sched_ack_done_lte;
  logic                        agent_sched_snoop_valid;
  logic           [LINE_W-1:0] agent_sched_snoop_line;
  logic                        agent_store_fill_valid;
  fau_fill_beat_t              agent_store_fill;
  logic                        agent_store_wb_ready;
  logic                        agent_store_snp_ready;
  logic                        agent_regs_log_valid;
  fau_log_t                    agent_regs_log;

  typedef enum logic [2:0] {
    SNP_IDLE   = 3'd0,
    SNP_SCHED  = 3'd1,
    SNP_RESULT = 3'd2,
    SNP_BEAT0  = 3'd3,
    SNP_BEAT1  = 3'd4,
    SNP_SENT   = 3'd5
  } snoop_step_e;

  logic                         started_q = 1'b0;
  snoop_step_e                  step_q;
  logic        [SNOOP_ID_W-1:0] id_q;
  logic                         hit_q;
  logic                         home_beat_q;
  logic        [     OWN_W-1:0] own_q;
  logic                         snoop_take;
  logic                         snprsp_take;
  logic                         sched_take;
  logic                         store_take;
  logic                         waiting;

  fau_agent u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ready                      (ready),
      .fau_home_req_valid         (fau_home_req_valid),
      .fau_home_req               (fau_home_req),
      .home_fau_req_ready         (home_fau_req_ready),
      .fau_home_ack_valid         (fau_home_ack_valid),
      .fau_home_ack_line          (fau_home_ack_line),
      .home_fau_ack_ready         (home_fau_ack_ready),
      .home_fau_fill_valid        (home_fau_fill_valid),
      .home_fau_fill              (home_fau_fill),
      .fau_home_fill_ready        (fau_home_fill_ready),
      .fau_home_wb_valid          (fau_home_wb_valid),
      .fau_home_wb                (fau_home_wb),
      .home_fau_wb_ready          (home_fau_wb_ready),
      .home_fau_snp_valid         (home_fau_snp_valid),
      .home_fau_snp               (home_fau_snp),
      .fau_home_snp_ready         (fau_home_snp_ready),
      .fau_home_snprsp_valid      (fau_home_snprsp_valid),
      .fau_home_snprsp            (fau_home_snprsp),
      .home_fau_snprsp_ready      (home_fau_snprsp_ready),
      .sched_agent_readown_valid  (sched_agent_readown_valid),
      .sched_agent_readown        (sched_agent_readown),
      .agent_sched_readown_ready  (agent_sched_readown_ready),
      .sched_agent_compack_valid  (sched_agent_compack_valid),
      .sched_agent_compack        (sched_agent_compack),
      .agent_sched_compack_ready  (agent_sched_compack_ready),
      .agent_sched_ack_done_valid (agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte   (agent_sched_ack_done_lte),
      .agent_sched_snoop_valid    (agent_sched_snoop_valid),
      .agent_sched_snoop_line     (agent_sched_snoop_line),
      .sched_agent_snoop_ready    (sched_agent_snoop_ready),
      .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
      .sched_agent_snoop_res      (sched_agent_snoop_res),
      .agent_store_fill_valid     (agent_store_fill_valid),
      .agent_store_fill           (agent_store_fill),
      .store_agent_fill_ready     (store_agent_fill_ready),
      .store_agent_wb_valid       (store_agent_wb_valid),
      .store_agent_wb             (store_agent_wb),
      .agent_store_wb_ready       (agent_store_wb_ready),
      .store_agent_snp_valid      (store_agent_snp_valid),
      .store_agent_snp            (store_agent_snp),
      .agent_store_snp_ready      (agent_store_snp_ready),
      .agent_regs_log_valid       (agent_regs_log_valid),
      .agent_regs_log             (agent_regs_log)
  );

  // reset in the first cycle only, ready stays high once raised
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (started_q && $past(ready)) assume (ready);
  end

  // the home keeps a snoop pending until it is taken
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n) && $past(ready && home_fau_snp_valid && !fau_home_snp_ready))
      assume (home_fau_snp_valid && (home_fau_snp == $past(home_fau_snp)));
  end

  // one snoop as the scheduler and the store see it
  assign snoop_take  = home_fau_snp_valid && fau_home_snp_ready;
  assign sched_take  = agent_sched_snoop_valid && sched_agent_snoop_ready;
  assign store_take  = store_agent_snp_valid && agent_store_snp_ready;
  assign snprsp_take = fau_home_snprsp_valid && home_fau_snprsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= SNP_IDLE;
      id_q <= '0;
      hit_q <= 1'b0;
      own_q <= '0;
      home_beat_q <= 1'b0;
    end else begin
      unique case (step_q)
        SNP_IDLE: begin
          if (snoop_take) begin
            step_q <= SNP_SCHED;
            id_q   <= home_fau_snp.id;
          end
        end
        SNP_SCHED: if (sched_take) step_q <= SNP_RESULT;
        SNP_RESULT: begin
          if (sched_agent_snoop_res_valid) begin
            step_q <= (sched_agent_snoop_res == SNP_HIT) ? SNP_BEAT0 : SNP_SENT;
            hit_q  <= (sched_agent_snoop_res == SNP_HIT);
          end
        end
        SNP_BEAT0: if (store_take) step_q <= SNP_BEAT1;
        SNP_BEAT1: if (store_take) step_q <= SNP_SENT;
        default:   ;
      endcase
      if (snprsp_take) home_beat_q <= fau_home_snprsp.hit && !fau_home_snprsp.beat;
      if (snprsp_take && (!fau_home_snprsp.hit || fau_home_snprsp.beat)) begin
        step_q <= SNP_IDLE;
        own_q  <= '0;
      end else if ((step_q != SNP_IDLE) && !waiting) begin
        own_q <= own_q + 1'b1;
      end
    end
  end

  // cycles spent waiting for the scheduler, the store or the home are not the agent's own
  assign waiting = ((step_q == SNP_SCHED) && !sched_agent_snoop_ready)
                || ((step_q == SNP_RESULT) && !sched_agent_snoop_res_valid)
                || (((step_q == SNP_BEAT0) || (step_q == SNP_BEAT1)) && !store_agent_snp_valid)
                || (fau_home_snprsp_valid && !home_fau_snprsp_ready);

  // the scheduler answers only a snoop it took, the store sends two beats after a hit
  always_comb begin
    if (rst_n) begin
      if (sched_agent_snoop_res_valid) assume (step_q == SNP_RESULT);
      if (store_agent_snp_valid) begin
        assume ((step_q == SNP_BEAT0) || (step_q == SNP_BEAT1));
        assume (store_agent_snp.beat == (step_q == SNP_BEAT1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n) && $past(store_agent_snp_valid && !agent_store_snp_ready))
      assume (store_agent_snp_valid && (store_agent_snp == $past(store_agent_snp)));
  end

  // checks
  always_comb begin
    if (rst_n) begin
      if (snoop_take) assert (step_q == SNP_IDLE);
      if (fau_home_snprsp_valid) begin
        assert (fau_home_snprsp.id == id_q);
        assert (fau_home_snprsp.hit == hit_q);
        if (!hit_q) assert (step_q == SNP_SENT && !fau_home_snprsp.beat);
        if (hit_q) assert (fau_home_snprsp.beat == home_beat_q);
        if (hit_q && fau_home_snprsp.beat) assert (step_q == SNP_SENT);
      end
      if (step_q == SNP_IDLE) assert (!fau_home_snprsp_valid);
      assert (own_q <= OWN_W'(OWN_BOUND));
    end
  end

endmodule
