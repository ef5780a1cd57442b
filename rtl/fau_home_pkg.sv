package fau_home_pkg;

  // message sizes, shared with the agents
  parameter int unsigned HOME_LINE_W = 42;
  parameter int unsigned HOME_BEAT_W = 256;
  parameter int unsigned HOME_AGENTS = 64;
  parameter int unsigned HOME_AGENT_W = 6;
  parameter int unsigned HOME_TRK_W = 6;
  parameter int unsigned HOME_SNP_ID_W = 8;
  parameter int unsigned HOME_MEM_ID_W = 6;

  // FAU_REDUCED selects the small build used by the layout runs and the formal proofs
`ifdef FAU_REDUCED
  parameter int unsigned HOME_REQS = 16;
  parameter int unsigned HOME_LTE_GEN = 8;
  parameter int unsigned HOME_LTE_WB = 4;
  parameter int unsigned HOME_LTE_EVICT = 4;
  parameter int unsigned HOME_SF_SETS = 16;
  parameter int unsigned HOME_WBUF_LINES = 4;
  parameter int unsigned HOME_WRITES = 8;
`else
  parameter int unsigned HOME_REQS = 128;
  parameter int unsigned HOME_LTE_GEN = 48;
  parameter int unsigned HOME_LTE_WB = 12;
  parameter int unsigned HOME_LTE_EVICT = 4;
  parameter int unsigned HOME_SF_SETS = 512;
  parameter int unsigned HOME_WBUF_LINES = 16;
  parameter int unsigned HOME_WRITES = 32;
`endif
  parameter int unsigned HOME_SF_WAYS = 8;
  parameter int unsigned HOME_SF_BANKS = 4;
  parameter int unsigned HOME_ERRLOG_DEPTH = 8;
  parameter int unsigned HOME_READY_DELAY = 136;
  parameter int unsigned HOME_COUNT_W = 32;

  // derived sizes
  parameter int unsigned HOME_LTE = HOME_LTE_GEN + HOME_LTE_WB + HOME_LTE_EVICT;
  parameter int unsigned HOME_LTE_WB_FIRST = HOME_LTE_GEN;
  parameter int unsigned HOME_LTE_EVICT_FIRST = HOME_LTE_GEN + HOME_LTE_WB;
  parameter int unsigned HOME_REQ_W = $clog2(HOME_REQS);
  parameter int unsigned HOME_LTE_W = $clog2(HOME_LTE);
  parameter int unsigned HOME_SET_W = $clog2(HOME_SF_SETS);
  parameter int unsigned HOME_BANK_W = $clog2(HOME_SF_BANKS);
  parameter int unsigned HOME_SF_ROWS = HOME_SF_SETS / HOME_SF_BANKS;
  parameter int unsigned HOME_ROW_W = $clog2(HOME_SF_ROWS);
  parameter int unsigned HOME_WAY_W = $clog2(HOME_SF_WAYS);
  parameter int unsigned HOME_SF_TAG_W = HOME_LINE_W - HOME_SET_W;
  parameter int unsigned HOME_WBUF_W = $clog2(HOME_WBUF_LINES);
  parameter int unsigned HOME_WRITE_W = $clog2(HOME_WRITES);

  // request opcodes, 2 and 3 are reserved
  typedef enum logic [1:0] {
    HOME_OP_READ_SHARED = 2'd0,
    HOME_OP_READ_OWN    = 2'd1
  } home_op_e;

  typedef enum logic {
    HOME_GRANT_SHARED = 1'b0,
    HOME_GRANT_OWNED  = 1'b1
  } home_grant_e;

  typedef enum logic {
    HOME_SNP_INVALIDATE = 1'b0,
    HOME_SNP_SHARE      = 1'b1
  } home_snp_kind_e;

  // snoop filter entry state
  typedef enum logic [1:0] {
    HOME_SF_INVALID = 2'd0,
    HOME_SF_SHARED  = 2'd1,
    HOME_SF_OWNED   = 2'd2
  } home_sf_state_e;

  // error log codes
  typedef enum logic [3:0] {
    HOME_ERR_NONE      = 4'd0,
    HOME_ERR_OPCODE    = 4'd1,
    HOME_ERR_NOT_READY = 4'd2,
    HOME_ERR_ACK       = 4'd3,
    HOME_ERR_WB_OWNER  = 4'd4,
    HOME_ERR_WB_BEAT   = 4'd5,
    HOME_ERR_SNP_ID    = 4'd6,
    HOME_ERR_SNP_AGENT = 4'd7,
    HOME_ERR_SNP_BEAT  = 4'd8
  } home_err_e;

  // agent channels
  typedef struct packed {
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_TRK_W-1:0]   trk;
    home_op_e                op;
    logic [HOME_LINE_W-1:0]  line;
  } home_req_t;

  typedef struct packed {
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_TRK_W-1:0]   trk;
    logic                    beat;
    home_grant_e             grant;
    logic [HOME_BEAT_W-1:0]  data;
  } home_fill_t;

  typedef struct packed {
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_LINE_W-1:0]  line;
  } home_ack_t;

  typedef struct packed {
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_LINE_W-1:0]  line;
    logic                    beat;
    logic                    dirty;
    logic [HOME_BEAT_W-1:0]  data;
  } home_wb_t;

  typedef struct packed {
    logic [HOME_AGENT_W-1:0]  agent;
    logic [HOME_SNP_ID_W-1:0] id;
    home_snp_kind_e           kind;
    logic [HOME_LINE_W-1:0]   line;
  } home_snp_t;

  typedef struct packed {
    logic [HOME_AGENT_W-1:0]  agent;
    logic [HOME_SNP_ID_W-1:0] id;
    logic                     hit;
    logic                     kept;
    logic                     beat;
    logic [HOME_BEAT_W-1:0]   data;
  } home_snprsp_t;

  // memory channels
  typedef struct packed {
    logic [HOME_MEM_ID_W-1:0] id;
    logic [HOME_LINE_W-1:0]   line;
  } home_mem_rd_t;

  typedef struct packed {
    logic [HOME_MEM_ID_W-1:0] id;
    logic                     beat;
    logic [HOME_BEAT_W-1:0]   data;
  } home_mem_rdata_t;

  typedef struct packed {
    logic [HOME_MEM_ID_W-1:0] id;
    logic [HOME_LINE_W-1:0]   line;
    logic                     beat;
    logic [HOME_BEAT_W-1:0]   data;
  } home_mem_wr_t;

  typedef struct packed {logic [HOME_MEM_ID_W-1:0] id;} home_mem_wrsp_t;

  // snoop filter entry as the table sees it
  typedef struct packed {
    home_sf_state_e         state;
    logic [HOME_AGENTS-1:0] holders;
  } home_sf_entry_t;

  // request buffer payload
  typedef struct packed {
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_TRK_W-1:0]   trk;
    home_op_e                op;
    logic                    gone;
  } home_rb_t;

  // ingress to table, one accepted request per cycle
  typedef struct packed {
    logic [HOME_REQ_W-1:0]  entry;
    home_rb_t               req;
    logic [HOME_LINE_W-1:0] line;
  } home_newreq_t;

  // data path to table, a write-back whose two beats are in the write buffer
  typedef struct packed {
    logic [HOME_WBUF_W-1:0]  slot;
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_LINE_W-1:0]  line;
    logic                    dirty;
  } home_wb_hdr_t;

  // table to snoop filter
  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_LINE_W-1:0] line;
    logic                   alloc;
  } home_sf_lookup_t;

  typedef enum logic [1:0] {
    HOME_WAY_HIT    = 2'd0,
    HOME_WAY_FREE   = 2'd1,
    HOME_WAY_VICTIM = 2'd2,
    HOME_WAY_NONE   = 2'd3
  } home_way_e;

  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    home_way_e              kind;
    logic [HOME_WAY_W-1:0]  way;
    home_sf_entry_t         entry;
    logic [HOME_LINE_W-1:0] victim_line;
  } home_sf_result_t;

  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_LINE_W-1:0] line;
    logic [HOME_WAY_W-1:0]  way;
    logic                   write;
    logic                   release_claim;
    home_sf_entry_t         entry;
  } home_sf_update_t;

  // table to snoop engine
  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_LINE_W-1:0] line;
    home_snp_kind_e         kind;
    logic [HOME_AGENTS-1:0] targets;
  } home_snoop_job_t;

  typedef struct packed {
    logic [HOME_LTE_W-1:0] lte;
    logic                  hit;
    logic                  kept;
    logic                  lost;
  } home_snoop_done_t;

  // snoop engine to data path, hit data for the fill buffer
  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic                   beat;
    logic [HOME_BEAT_W-1:0] data;
  } home_fb_beat_t;

  // table to data path
  typedef struct packed {
    logic [HOME_LTE_W-1:0]   lte;
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_TRK_W-1:0]   trk;
    home_grant_e             grant;
    logic                    from_wbuf;
    logic [HOME_WBUF_W-1:0]  slot;
  } home_fill_cmd_t;

  typedef struct packed {
    logic [HOME_LTE_W-1:0] lte;
    logic                  dropped;
  } home_fill_done_t;

  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_WBUF_W-1:0] slot;
  } home_copy_done_t;

  // table to memory interface
  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_LINE_W-1:0] line;
  } home_mem_read_cmd_t;

  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_LINE_W-1:0] line;
    logic [HOME_WBUF_W-1:0] slot;
  } home_mem_write_cmd_t;

  // memory interface and data path, write buffer read-out
  typedef struct packed {
    logic [HOME_WBUF_W-1:0] slot;
    logic                   beat;
  } home_wbuf_rd_t;

  // error report of a unit to the register file
  typedef struct packed {
    home_err_e               code;
    logic [HOME_AGENT_W-1:0] agent;
    logic [7:0]              aux;
    logic [HOME_LINE_W-1:0]  line;
  } home_err_t;

  // event counters
  typedef struct packed {
    logic req;
    logic snoop;
    logic evict;
    logic mem_read;
    logic mem_write;
  } home_events_t;

  function automatic logic [HOME_SET_W-1:0] home_set(logic [HOME_LINE_W-1:0] line);
    return line[HOME_SET_W-1:0];
  endfunction

  function automatic logic [HOME_BANK_W-1:0] home_bank(logic [HOME_LINE_W-1:0] line);
    return line[HOME_BANK_W-1:0];
  endfunction

  // lowest set bit of a line table entry vector
  function automatic logic [HOME_LTE_W-1:0] home_lte_index(logic [HOME_LTE-1:0] vector);
    logic [HOME_LTE_W-1:0] index;
    index = '0;
    for (int i = HOME_LTE - 1; i >= 0; i--) begin
      if (vector[i]) index = HOME_LTE_W'(i);
    end
    return index;
  endfunction

endpackage
