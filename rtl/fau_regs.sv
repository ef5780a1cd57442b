module fau_regs
  import fau_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ready,
    input  logic                          apb_fau_psel,
    input  logic                          apb_fau_penable,
    input  logic                          apb_fau_pwrite,
    input  logic        [           11:0] apb_fau_paddr,
    input  logic        [           31:0] apb_fau_pwdata,
    input  logic        [            3:0] apb_fau_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // protection attributes are accepted and ignored
    input  logic        [            2:0] apb_fau_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [           31:0] fau_apb_prdata,
    output logic                          fau_apb_pready,
    output logic                          fau_apb_pslverr,
    output fau_region_t [NUM_REGIONS-1:0] regs_ingress_region,
    output logic                          regs_ingress_hold,
    input  logic        [NUM_REGIONS-1:0] ingress_regs_region_busy,
    input  logic                          ingress_regs_unchecked,
    input  logic        [NUM_REGIONS-1:0] sched_regs_region_busy,
    input  logic                          ingress_regs_log_valid,
    input  fau_log_t                      ingress_regs_log,
    input  logic                          agent_regs_log_valid,
    input  fau_log_t                      agent_regs_log,
    input  logic                          sync_regs_log_valid,
    input  fau_log_t                      sync_regs_log,
    output logic                          regs_sync_bar_reset_valid,
    output logic        [      BAR_W-1:0] regs_sync_bar_reset_id,
    output logic                          fau_soc_irq
);

  localparam logic [31:0] ID_VALUE = 32'h4641_5501;

  // register offsets
  localparam logic [11:0] OFS_ID = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_APPLY = 12'h008;
  localparam logic [11:0] OFS_BAR_RESET = 12'h00C;
  localparam logic [11:0] OFS_IRQ_EN = 12'h010;
  localparam logic [11:0] OFS_IRQ_STATUS = 12'h014;
  localparam logic [11:0] OFS_LOG_COUNT = 12'h018;
  localparam logic [11:0] OFS_LOG_POP = 12'h01C;
  localparam logic [11:0] OFS_LOG_INFO = 12'h020;
  localparam logic [11:0] OFS_LOG_ADDR_LO = 12'h024;
  localparam logic [11:0] OFS_LOG_ADDR_HI = 12'h028;
  localparam logic [11:0] OFS_REGION = 12'h100;
  localparam logic [11:0] OFS_REGION_END = OFS_REGION + 12'(NUM_REGIONS * 32);

  // fields within a region block
  localparam logic [4:0] FLD_BASE_LO = 5'h00;
  localparam logic [4:0] FLD_BASE_HI = 5'h04;
  localparam logic [4:0] FLD_LIMIT_LO = 5'h08;
  localparam logic [4:0] FLD_LIMIT_HI = 5'h0C;
  localparam logic [4:0] FLD_CTRL = 5'h10;

  localparam int unsigned REGION_OFS_W = REGION_W + 5;
  localparam int unsigned PAGE_LO_W = 20;
  localparam int unsigned PAGE_HI_W = PAGE_W - PAGE_LO_W;
  localparam int unsigned LOG_PTR_W = $clog2(ERRLOG_DEPTH);
  localparam int unsigned LOG_CNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int unsigned LOST_W = 8;

  // apb decode
  logic                           access;
  logic                           complete;
  logic                           wr_fire;
  logic                           strobe_ok;
  logic                           addr_known;
  logic                           addr_writable;
  logic                           addr_readable;
  logic                           access_err;
  logic        [            31:0] read_value;
  logic        [            31:0] prdata_q;
  logic                           pslverr_q;
  logic                           in_region;
  logic        [REGION_OFS_W-1:0] region_offset;
  logic        [    REGION_W-1:0] region_sel;
  logic        [             4:0] region_field;

  // write strobes
  logic                           wr_apply;
  logic                           wr_bar_reset;
  logic                           wr_irq_en;
  logic                           wr_log_pop;
  logic                           wr_region;

  // region table and apply
  fau_region_t [ NUM_REGIONS-1:0] shadow_q;
  fau_region_t [ NUM_REGIONS-1:0] active_q;
  logic        [ NUM_REGIONS-1:0] pending_q;
  logic        [ NUM_REGIONS-1:0] apply_mask;
  logic                           commit;

  // error log
  fau_log_t                       log_q             [ERRLOG_DEPTH];
  logic        [   LOG_PTR_W-1:0] log_rd_ptr_q;
  logic        [   LOG_PTR_W-1:0] log_wr_ptr_q;
  logic        [   LOG_CNT_W-1:0] log_count_q;
  logic        [      LOST_W-1:0] log_lost_q;
  logic                           log_take_ingress;
  logic                           log_take_agent;
  logic                           log_take_sync;
  logic        [   LOG_PTR_W-1:0] log_agent_ptr;
  logic        [   LOG_PTR_W-1:0] log_sync_ptr;
  logic        [   LOG_CNT_W-1:0] log_room;
  logic        [   LOG_CNT_W-1:0] log_take_count;
  logic                           log_pop;
  logic                           log_clear_lost;
  logic        [             1:0] log_lost_now;
  logic        [        LOST_W:0] log_lost_sum;
  logic                           log_empty;
  fau_log_t                       log_head;

  logic                           irq_en_q;
  logic                           bar_reset_valid_q;
  logic        [       BAR_W-1:0] bar_reset_id_q;

  // apb handshake, read data sampled before the access phase completes
  assign access         = apb_fau_psel && apb_fau_penable;
  assign fau_apb_pready = ready;
  assign complete       = access && ready;
  assign strobe_ok      = (apb_fau_pstrb == 4'hF);

  assign in_region      = (apb_fau_paddr >= OFS_REGION) && (apb_fau_paddr < OFS_REGION_END);
  assign region_offset  = REGION_OFS_W'(apb_fau_paddr - OFS_REGION);
  assign region_sel     = region_offset[5+:REGION_W];
  assign region_field   = region_offset[4:0];

  always_comb begin
    addr_known    = 1'b1;
    addr_writable = 1'b0;
    addr_readable = 1'b1;
    if (in_region) begin
      addr_writable = 1'b1;
      unique case (region_field)
        FLD_BASE_LO, FLD_BASE_HI, FLD_LIMIT_LO, FLD_LIMIT_HI, FLD_CTRL: addr_known = 1'b1;
        default: addr_known = 1'b0;
      endcase
    end else begin
      unique case (apb_fau_paddr)
        OFS_ID, OFS_STATUS, OFS_IRQ_STATUS, OFS_LOG_COUNT, OFS_LOG_INFO, OFS_LOG_ADDR_LO, OFS_LOG_ADDR_HI:
        ;
        OFS_APPLY, OFS_IRQ_EN: addr_writable = 1'b1;
        OFS_BAR_RESET, OFS_LOG_POP: begin
          addr_writable = 1'b1;
          addr_readable = 1'b0;
        end
        default: addr_known = 1'b0;
      endcase
    end
  end

  assign access_err = !addr_known || (apb_fau_pwrite && (!addr_writable || !strobe_ok));

  // read mux
  assign log_empty  = (log_count_q == '0);
  assign log_head   = log_empty ? '0 : log_q[log_rd_ptr_q];

  always_comb begin
    read_value = '0;
    if (in_region) begin
      unique case (region_field)
        FLD_BASE_LO: read_value[31:12] = shadow_q[region_sel].base[PAGE_LO_W-1:0];
        FLD_BASE_HI: read_value[PAGE_HI_W-1:0] = shadow_q[region_sel].base[PAGE_W-1:PAGE_LO_W];
        FLD_LIMIT_LO: read_value[31:12] = shadow_q[region_sel].limit[PAGE_LO_W-1:0];
        FLD_LIMIT_HI: read_value[PAGE_HI_W-1:0] = shadow_q[region_sel].limit[PAGE_W-1:PAGE_LO_W];
        FLD_CTRL:
        read_value[1:0] = {shadow_q[region_sel].mode == MODE_PASSTHRU, shadow_q[region_sel].en};
        default: read_value = '0;
      endcase
    end else begin
      unique case (apb_fau_paddr)
        OFS_ID:          read_value = ID_VALUE;
        OFS_STATUS:      read_value[2:0] = {log_lost_q != '0, !log_empty, pending_q != '0};
        OFS_APPLY:       read_value[NUM_REGIONS-1:0] = pending_q;
        OFS_IRQ_EN:      read_value[0] = irq_en_q;
        OFS_IRQ_STATUS:  read_value[0] = !log_empty;
        OFS_LOG_COUNT: begin
          read_value[LOG_CNT_W-1:0] = log_count_q;
          read_value[8+:LOST_W]     = log_lost_q;
        end
        OFS_LOG_INFO: begin
          read_value[3:0]   = log_head.code;
          read_value[7:4]   = log_head.opcode;
          read_value[9:8]   = log_head.size;
          read_value[23:16] = log_head.rid;
          read_value[31:24] = log_head.tag;
        end
        OFS_LOG_ADDR_LO: read_value = log_head.addr[31:0];
        OFS_LOG_ADDR_HI: read_value[ADDR_W-33:0] = log_head.addr[ADDR_W-1:32];
        default:         read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_fau_psel && !complete) begin
      prdata_q  <= (apb_fau_pwrite || access_err || !addr_readable) ? '0 : read_value;
      pslverr_q <= access_err;
    end
  end

  assign fau_apb_prdata  = prdata_q;
  assign fau_apb_pslverr = pslverr_q && access;

  // writes
  assign wr_fire         = complete && apb_fau_pwrite && !access_err;
  assign wr_apply        = wr_fire && !in_region && (apb_fau_paddr == OFS_APPLY);
  assign wr_bar_reset    = wr_fire && !in_region && (apb_fau_paddr == OFS_BAR_RESET);
  assign wr_irq_en       = wr_fire && !in_region && (apb_fau_paddr == OFS_IRQ_EN);
  assign wr_log_pop      = wr_fire && !in_region && (apb_fau_paddr == OFS_LOG_POP);
  assign wr_region       = wr_fire && in_region;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (wr_region) begin
      unique case (region_field)
        FLD_BASE_LO: shadow_q[region_sel].base[PAGE_LO_W-1:0] <= apb_fau_pwdata[31:12];
        FLD_BASE_HI: shadow_q[region_sel].base[PAGE_W-1:PAGE_LO_W] <= apb_fau_pwdata[PAGE_HI_W-1:0];
        FLD_LIMIT_LO: shadow_q[region_sel].limit[PAGE_LO_W-1:0] <= apb_fau_pwdata[31:12];
        FLD_LIMIT_HI:
        shadow_q[region_sel].limit[PAGE_W-1:PAGE_LO_W] <= apb_fau_pwdata[PAGE_HI_W-1:0];
        FLD_CTRL: begin
          shadow_q[region_sel].en   <= apb_fau_pwdata[0];
          shadow_q[region_sel].mode <= apb_fau_pwdata[1] ? MODE_PASSTHRU : MODE_OWNED;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_en_q <= 1'b0;
    else if (wr_irq_en) irq_en_q <= apb_fau_pwdata[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_reset_valid_q <= 1'b0;
      bar_reset_id_q    <= '0;
    end else begin
      bar_reset_valid_q <= wr_bar_reset;
      if (wr_bar_reset) bar_reset_id_q <= apb_fau_pwdata[BAR_W-1:0];
    end
  end

  assign regs_sync_bar_reset_valid = bar_reset_valid_q;
  assign regs_sync_bar_reset_id = bar_reset_id_q;

  // apply
  // no commit in the cycle of an apply write, so that its mask joins the pending one and
  // both become active together.
  assign apply_mask = wr_apply ? apb_fau_pwdata[NUM_REGIONS-1:0] : '0;
  assign regs_ingress_hold = (pending_q != '0);
  assign commit = regs_ingress_hold && !wr_apply && !ingress_regs_unchecked
                && ((pending_q & (ingress_regs_region_busy | sched_regs_region_busy)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= '0;
    else if (commit || wr_apply) pending_q <= (commit ? '0 : pending_q) | apply_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (commit) begin
      for (int i = 0; i < NUM_REGIONS; i++) begin
        if (pending_q[i]) active_q[i] <= shadow_q[i];
      end
    end
  end

  assign regs_ingress_region = active_q;

  // error log, ingress ahead of the agent ahead of the synchronization unit
  // a pop in the same cycle makes room for a push into a full log
  assign log_pop = wr_log_pop && apb_fau_pwdata[0] && !log_empty;
  assign log_clear_lost = wr_log_pop && apb_fau_pwdata[1];
  assign log_room = LOG_CNT_W'(ERRLOG_DEPTH) - log_count_q + LOG_CNT_W'(log_pop);
  assign log_take_ingress = ingress_regs_log_valid && (log_room != '0);
  assign log_take_agent = agent_regs_log_valid && (log_room > LOG_CNT_W'(log_take_ingress));
  assign log_take_sync = sync_regs_log_valid &&
      (log_room > (LOG_CNT_W'(log_take_ingress) + LOG_CNT_W'(log_take_agent)));
  assign log_agent_ptr = log_wr_ptr_q + LOG_PTR_W'(log_take_ingress);
  assign log_sync_ptr = log_agent_ptr + LOG_PTR_W'(log_take_agent);
  assign log_take_count = LOG_CNT_W'(log_take_ingress) + LOG_CNT_W'(log_take_agent) +
                          LOG_CNT_W'(log_take_sync);
  assign log_lost_now = 2'(ingress_regs_log_valid && !log_take_ingress) +
                        2'(agent_regs_log_valid && !log_take_agent) +
                        2'(sync_regs_log_valid && !log_take_sync);
  assign log_lost_sum = (LOST_W + 1)'(log_clear_lost ? '0 : log_lost_q) +
                        (LOST_W + 1)'(log_lost_now);

  always_ff @(posedge clk) begin
    if (log_take_ingress) log_q[log_wr_ptr_q] <= ingress_regs_log;
    if (log_take_agent) log_q[log_agent_ptr] <= agent_regs_log;
    if (log_take_sync) log_q[log_sync_ptr] <= sync_regs_log;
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

  assign fau_soc_irq = irq_en_q && !log_empty;

endmodule
