module fau_home_regs
  import fau_home_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           home_ready,
    input  logic                           apb_home_psel,
    input  logic                           apb_home_penable,
    input  logic                           apb_home_pwrite,
    input  logic         [           11:0] apb_home_paddr,
    // verilator lint_off UNUSEDSIGNAL
    // every writable field sits in the low two bits
    input  logic         [           31:0] apb_home_pwdata,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [            3:0] apb_home_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // protection attributes are accepted and ignored
    input  logic         [            2:0] apb_home_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [           31:0] home_apb_prdata,
    output logic                           home_apb_pready,
    output logic                           home_apb_pslverr,
    output logic                           home_soc_irq,
    input  logic                           ingress_regs_err_valid,
    input  home_err_t                      ingress_regs_err,
    input  logic                           table_regs_err_valid,
    input  home_err_t                      table_regs_err,
    input  logic                           snoop_regs_err_valid,
    input  home_err_t                      snoop_regs_err,
    input  home_events_t                   unit_regs_events,
    input  logic         [HOME_AGENTS-1:0] ingress_agent_ready,
    input  logic         [HOME_AGENTS-1:0] ingress_sweep_mask,
    input  logic                           sf_regs_sweep_busy,
    input  logic                           sf_regs_init_done
);

  localparam logic [31:0] ID_VALUE = 32'h484E_0100;

  // register offsets
  localparam logic [11:0] OFS_ID = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_CTRL = 12'h008;
  localparam logic [11:0] OFS_COUNT_CLEAR = 12'h00C;
  localparam logic [11:0] OFS_IRQ_EN = 12'h010;
  localparam logic [11:0] OFS_IRQ_STATUS = 12'h014;
  localparam logic [11:0] OFS_LOG_COUNT = 12'h018;
  localparam logic [11:0] OFS_LOG_POP = 12'h01C;
  localparam logic [11:0] OFS_LOG_INFO = 12'h020;
  localparam logic [11:0] OFS_LOG_LINE_LO = 12'h024;
  localparam logic [11:0] OFS_LOG_LINE_HI = 12'h028;
  localparam logic [11:0] OFS_AGENT_READY_LO = 12'h030;
  localparam logic [11:0] OFS_AGENT_READY_HI = 12'h034;
  localparam logic [11:0] OFS_SWEEP_PEND_LO = 12'h038;
  localparam logic [11:0] OFS_SWEEP_PEND_HI = 12'h03C;
  localparam logic [11:0] OFS_REQ_COUNT = 12'h040;
  localparam logic [11:0] OFS_SNOOP_COUNT = 12'h044;
  localparam logic [11:0] OFS_EVICT_COUNT = 12'h048;
  localparam logic [11:0] OFS_MEM_READ_COUNT = 12'h04C;
  localparam logic [11:0] OFS_MEM_WRITE_COUNT = 12'h050;

  localparam int unsigned NUM_COUNTERS = 5;
  localparam int unsigned LOG_PTR_W = $clog2(HOME_ERRLOG_DEPTH);
  localparam int unsigned LOG_CNT_W = $clog2(HOME_ERRLOG_DEPTH + 1);
  localparam int unsigned LOST_W = 8;
  localparam int unsigned LINE_HI_W = HOME_LINE_W - 32;

  // apb decode
  logic                         access;
  logic                         complete;
  logic                         strobe_ok;
  logic                         addr_known;
  logic                         addr_writable;
  logic                         addr_readable;
  logic                         access_err;
  logic                         wr_fire;
  logic      [            31:0] read_value;
  logic      [            31:0] prdata_q;
  logic                         pslverr_q;

  // control
  logic                         wr_ctrl;
  logic                         wr_count_clear;
  logic                         wr_irq_en;
  logic                         wr_log_pop;
  logic                         count_en_q;
  logic                         irq_en_q;

  // counters, in the order of the register map
  logic      [NUM_COUNTERS-1:0] count_event;
  logic      [NUM_COUNTERS-1:0] count_event_q;
  logic                         count_clear;
  logic                         count_take;
  logic      [HOME_COUNT_W-1:0] count_q          [     NUM_COUNTERS];

  // error log
  home_err_t                    log_q            [HOME_ERRLOG_DEPTH];
  logic      [   LOG_PTR_W-1:0] log_rd_ptr_q;
  logic      [   LOG_PTR_W-1:0] log_wr_ptr_q;
  logic      [   LOG_CNT_W-1:0] log_count_q;
  logic      [      LOST_W-1:0] log_lost_q;
  logic      [   LOG_CNT_W-1:0] log_room;
  logic                         log_take_ingress;
  logic                         log_take_table;
  logic                         log_take_snoop;
  logic      [   LOG_PTR_W-1:0] log_table_ptr;
  logic      [   LOG_PTR_W-1:0] log_snoop_ptr;
  logic      [   LOG_CNT_W-1:0] log_take_count;
  logic      [             1:0] log_lost_now;
  logic      [        LOST_W:0] log_lost_sum;
  logic                         log_pop;
  logic                         log_clear_lost;
  logic                         log_empty;
  home_err_t                    log_head;

  // apb handshake, read data sampled before the access phase completes
  assign access          = apb_home_psel && apb_home_penable;
  assign home_apb_pready = home_ready;
  assign complete        = access && home_ready;
  assign strobe_ok       = (apb_home_pstrb == 4'hF);

  always_comb begin
    addr_known    = 1'b1;
    addr_writable = 1'b0;
    addr_readable = 1'b1;
    unique case (apb_home_paddr)
      OFS_ID, OFS_STATUS, OFS_IRQ_STATUS, OFS_LOG_COUNT, OFS_LOG_INFO, OFS_LOG_LINE_LO,
          OFS_LOG_LINE_HI, OFS_AGENT_READY_LO, OFS_AGENT_READY_HI, OFS_SWEEP_PEND_LO,
          OFS_SWEEP_PEND_HI, OFS_REQ_COUNT, OFS_SNOOP_COUNT, OFS_EVICT_COUNT, OFS_MEM_READ_COUNT,
          OFS_MEM_WRITE_COUNT:
      ;
      OFS_CTRL, OFS_IRQ_EN: addr_writable = 1'b1;
      OFS_COUNT_CLEAR, OFS_LOG_POP: begin
        addr_writable = 1'b1;
        addr_readable = 1'b0;
      end
      default: addr_known = 1'b0;
    endcase
  end

  assign access_err = !addr_known || (apb_home_pwrite && (!addr_writable || !strobe_ok));

  // read mux
  assign log_empty  = (log_count_q == '0);
  assign log_head   = log_empty ? '0 : log_q[log_rd_ptr_q];

  always_comb begin
    read_value = '0;
    unique case (apb_home_paddr)
      OFS_ID: read_value = ID_VALUE;
      OFS_STATUS:
      read_value[3:0] = {sf_regs_init_done, sf_regs_sweep_busy, log_lost_q != '0, !log_empty};
      OFS_CTRL: read_value[0] = count_en_q;
      OFS_IRQ_EN: read_value[0] = irq_en_q;
      OFS_IRQ_STATUS: read_value[0] = !log_empty;
      OFS_LOG_COUNT: begin
        read_value[LOG_CNT_W-1:0] = log_count_q;
        read_value[8+:LOST_W]     = log_lost_q;
      end
      OFS_LOG_INFO: begin
        read_value[3:0]   = log_head.code;
        read_value[9:4]   = log_head.agent;
        read_value[23:16] = log_head.aux;
      end
      OFS_LOG_LINE_LO: read_value = log_head.line[31:0];
      OFS_LOG_LINE_HI: read_value[LINE_HI_W-1:0] = log_head.line[HOME_LINE_W-1:32];
      OFS_AGENT_READY_LO: read_value = ingress_agent_ready[31:0];
      OFS_AGENT_READY_HI: read_value = ingress_agent_ready[63:32];
      OFS_SWEEP_PEND_LO: read_value = ingress_sweep_mask[31:0];
      OFS_SWEEP_PEND_HI: read_value = ingress_sweep_mask[63:32];
      OFS_REQ_COUNT: read_value = count_q[0];
      OFS_SNOOP_COUNT: read_value = count_q[1];
      OFS_EVICT_COUNT: read_value = count_q[2];
      OFS_MEM_READ_COUNT: read_value = count_q[3];
      OFS_MEM_WRITE_COUNT: read_value = count_q[4];
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (apb_home_psel && !complete) begin
      prdata_q <= (apb_home_pwrite || access_err || !addr_readable) ? '0 : read_value;
    end
  end

  // PSLVERR comes from its flop alone, set from the setup phase until the access completes,
  // because gating it with PENABLE at the port leaves too little of the cycle to the requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pslverr_q <= 1'b0;
    else if (!apb_home_psel || complete) pslverr_q <= 1'b0;
    else pslverr_q <= access_err;
  end

  assign home_apb_prdata  = prdata_q;
  assign home_apb_pslverr = pslverr_q;

  // writes
  assign wr_fire          = complete && apb_home_pwrite && !access_err;
  assign wr_ctrl          = wr_fire && (apb_home_paddr == OFS_CTRL);
  assign wr_count_clear   = wr_fire && (apb_home_paddr == OFS_COUNT_CLEAR);
  assign wr_irq_en        = wr_fire && (apb_home_paddr == OFS_IRQ_EN);
  assign wr_log_pop       = wr_fire && (apb_home_paddr == OFS_LOG_POP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_en_q <= 1'b1;
    else if (wr_ctrl) count_en_q <= apb_home_pwdata[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_en_q <= 1'b0;
    else if (wr_irq_en) irq_en_q <= apb_home_pwdata[0];
  end

  // event counters
  assign count_clear = wr_count_clear && apb_home_pwdata[0];
  assign count_event = {
    unit_regs_events.mem_write,
    unit_regs_events.mem_read,
    unit_regs_events.evict,
    unit_regs_events.snoop,
    unit_regs_events.req
  };

  // Events are registered before they are counted, because the request and memory events come
  // from ports of the block through ingress and the memory interface late in the cycle. The
  // enable and a clear still act on the event's own cycle.
  assign count_take = count_en_q && !count_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_event_q <= '0;
    else count_event_q <= count_event & {NUM_COUNTERS{count_take}};
  end

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) count_q[c] <= '0;
      else if (count_clear) count_q[c] <= '0;
      else if (count_event_q[c]) count_q[c] <= count_q[c] + 1'b1;
    end
  end

  // error log, ingress ahead of the line table ahead of the snoop engine
  // a pop in the same cycle makes room for a report into a full log
  assign log_pop = wr_log_pop && apb_home_pwdata[0] && !log_empty;
  assign log_clear_lost = wr_log_pop && apb_home_pwdata[1];
  assign log_room = LOG_CNT_W'(HOME_ERRLOG_DEPTH) - log_count_q + LOG_CNT_W'(log_pop);
  assign log_take_ingress = ingress_regs_err_valid && (log_room != '0);
  assign log_take_table = table_regs_err_valid && (log_room > LOG_CNT_W'(log_take_ingress));
  assign log_take_snoop = snoop_regs_err_valid &&
      (log_room > (LOG_CNT_W'(log_take_ingress) + LOG_CNT_W'(log_take_table)));
  assign log_table_ptr = log_wr_ptr_q + LOG_PTR_W'(log_take_ingress);
  assign log_snoop_ptr = log_table_ptr + LOG_PTR_W'(log_take_table);
  assign log_take_count = LOG_CNT_W'(log_take_ingress) + LOG_CNT_W'(log_take_table) +
      LOG_CNT_W'(log_take_snoop);
  assign log_lost_now = 2'(ingress_regs_err_valid && !log_take_ingress) +
      2'(table_regs_err_valid && !log_take_table) + 2'(snoop_regs_err_valid && !log_take_snoop);
  assign log_lost_sum = (LOST_W + 1)'(log_clear_lost ? '0 : log_lost_q) +
      (LOST_W + 1)'(log_lost_now);

  always_ff @(posedge clk) begin
    if (log_take_ingress) log_q[log_wr_ptr_q] <= ingress_regs_err;
    if (log_take_table) log_q[log_table_ptr] <= table_regs_err;
    if (log_take_snoop) log_q[log_snoop_ptr] <= snoop_regs_err;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_ptr_q <= '0;
      log_wr_ptr_q <= '0;
      log_count_q  <= '0;
      log_lost_q   <= '0;
    end else begin
      if (log_pop) log_rd_ptr_q <= log_rd_ptr_q + 1'b1;
      if (log_take_count != '0) log_wr_ptr_q <= log_wr_ptr_q + LOG_PTR_W'(log_take_count);
      if ((log_take_count != '0) || log_pop) begin
        log_count_q <= log_count_q + log_take_count - LOG_CNT_W'(log_pop);
      end
      if (log_clear_lost || (log_lost_now != '0)) begin
        log_lost_q <= log_lost_sum[LOST_W] ? '1 : log_lost_sum[LOST_W-1:0];
      end
    end
  end

  assign home_soc_irq = irq_en_q && !log_empty;

endmodule
