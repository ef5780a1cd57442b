package fau_pkg;

  // sizes
  parameter int unsigned ADDR_W = 48;
  parameter int unsigned LINE_W = 42;
  parameter int unsigned RID_W = 8;
  parameter int unsigned TAG_W = 8;
  parameter int unsigned AUX_W = 32;
  parameter int unsigned PAYLOAD_W = 256;
  parameter int unsigned OPND_W = 128;
  parameter int unsigned BEAT_W = 256;
  parameter int unsigned ROW_W = 128;
  parameter int unsigned WORDPAIRS = 2 * BEAT_W / ROW_W;
  parameter int unsigned ROW_LANES = ROW_W / 32;

  // FAU_REDUCED selects the small build used by the layout runs and the formal proofs
`ifdef FAU_REDUCED
  parameter int unsigned NUM_ENTRIES = 16;
  parameter int unsigned NUM_LTE = 8;
  parameter int unsigned NUM_SETS = 8;
  parameter int unsigned NUM_PARTIALS = 2;
  parameter int unsigned NUM_TRACKERS = 4;
  parameter int unsigned NUM_BARRIERS = 4;
  parameter int unsigned NUM_WAITERS = 8;
`else
  parameter int unsigned NUM_ENTRIES = 128;
  parameter int unsigned NUM_LTE = 64;
  parameter int unsigned NUM_SETS = 64;
  parameter int unsigned NUM_PARTIALS = 8;
  parameter int unsigned NUM_TRACKERS = 48;
  parameter int unsigned NUM_BARRIERS = 64;
  parameter int unsigned NUM_WAITERS = 256;
`endif
  parameter int unsigned NUM_WAYS = 8;
  parameter int unsigned NUM_BANKS = 8;

  parameter int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  parameter int unsigned LTE_W = $clog2(NUM_LTE);
  parameter int unsigned SET_W = $clog2(NUM_SETS);
  parameter int unsigned WAY_W = $clog2(NUM_WAYS);
  parameter int unsigned LINE_TAG_W = LINE_W - SET_W;
  parameter int unsigned BANK_W = $clog2(NUM_BANKS);
  parameter int unsigned BANK_ROWS = NUM_SETS / 2 * NUM_WAYS;
  parameter int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  parameter int unsigned TRK_W = $clog2(NUM_TRACKERS);
  parameter int unsigned BAR_W = $clog2(NUM_BARRIERS);
  parameter int unsigned BAR_COUNT_W = 9;
  parameter int unsigned BAR_GEN_W = 16;
  parameter int unsigned WAITER_W = $clog2(NUM_WAITERS);
  parameter int unsigned TIMEOUT_W = 24;
  parameter int unsigned TIME_W = 32;
  parameter int unsigned NUM_REGIONS = 16;
  parameter int unsigned REGION_W = $clog2(NUM_REGIONS);
  parameter int unsigned PAGE_W = ADDR_W - 12;
  parameter int unsigned ERRLOG_DEPTH = 8;
  parameter int unsigned SNOOP_ID_W = 8;
  parameter int unsigned RSP_CREDIT_W = 8;
  parameter int unsigned ALU_RSP_SLOTS = 16;
  parameter int unsigned READY_DELAY = 16;
  parameter int unsigned ISSUE_BURST = 16;

  // opcodes
  typedef enum logic [3:0] {
    OP_SWAP    = 4'd0,
    OP_ADD     = 4'd1,
    OP_AND     = 4'd2,
    OP_OR      = 4'd3,
    OP_XOR     = 4'd4,
    OP_MIN     = 4'd5,
    OP_MAX     = 4'd6,
    OP_MINU    = 4'd7,
    OP_MAXU    = 4'd8,
    OP_CAS     = 4'd9,
    OP_WAITNE  = 4'd10,
    OP_BARRIER = 4'd11
  } fau_op_e;

  typedef enum logic [1:0] {
    SZ_W = 2'd0,
    SZ_D = 2'd1,
    SZ_Q = 2'd2
  } fau_size_e;

  // response status
  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_RECHECK     = 4'd1,
    ST_TIMEOUT     = 4'd2,
    ST_RETRY       = 4'd3,
    ST_ABORTED     = 4'd4,
    ST_ERR_ALIGN   = 4'd8,
    ST_ERR_REGION  = 4'd9,
    ST_ERR_OPCODE  = 4'd10,
    ST_ERR_BARRIER = 4'd11,
    ST_LOG_CREDIT  = 4'd12,
    ST_LOG_FILL    = 4'd13
  } fau_status_e;

  typedef enum logic {
    MODE_OWNED    = 1'b0,
    MODE_PASSTHRU = 1'b1
  } fau_mode_e;

  // fabric request channel
  typedef struct packed {
    fau_op_e           opcode;
    fau_size_e         size;
    logic              nr;
    logic [RID_W-1:0]  rid;
    logic [TAG_W-1:0]  tag;
    logic [ADDR_W-1:0] addr;
    logic [AUX_W-1:0]  aux;
  } fau_req_hdr_t;

  typedef struct packed {
    fau_req_hdr_t         hdr;
    logic [PAYLOAD_W-1:0] payload;
  } fau_req_flit_t;

  parameter int unsigned REQ_HDR_W = $bits(fau_req_hdr_t);
  parameter int unsigned REQ_FLIT_W = $bits(fau_req_flit_t);

  // fabric response channel
  typedef struct packed {
    logic [RID_W-1:0]  rid;
    logic [TAG_W-1:0]  tag;
    fau_status_e       status;
    logic [OPND_W-1:0] data;
  } fau_rsp_t;

  // home channels
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [TRK_W-1:0]  trk;
  } fau_home_req_t;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    logic              beat;
    logic [BEAT_W-1:0] data;
  } fau_fill_t;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic              beat;
    logic              dirty;
    logic [BEAT_W-1:0] data;
  } fau_wb_t;

  typedef struct packed {
    logic [LINE_W-1:0]     line;
    logic [SNOOP_ID_W-1:0] id;
  } fau_snp_t;

  typedef struct packed {
    logic [SNOOP_ID_W-1:0] id;
    logic                  hit;
    logic                  beat;
    logic [BEAT_W-1:0]     data;
  } fau_snprsp_t;

  // region table
  typedef struct packed {
    logic              en;
    fau_mode_e         mode;
    logic [PAGE_W-1:0] base;
    logic [PAGE_W-1:0] limit;
  } fau_region_t;

  // error log
  typedef struct packed {
    fau_status_e       code;
    fau_op_e           opcode;
    fau_size_e         size;
    logic [RID_W-1:0]  rid;
    logic [TAG_W-1:0]  tag;
    logic [ADDR_W-1:0] addr;
  } fau_log_t;

  // ingress to scheduler, one decoded request per cycle
  typedef struct packed {
    logic [ENTRY_W-1:0]  entry;
    logic [LINE_W-1:0]   line;
    logic [REGION_W-1:0] region;
    fau_mode_e           mode;
    fau_op_e             opcode;
    fau_size_e           size;
    logic                nr;
    logic [5:0]          offset;
    logic [RID_W-1:0]    rid;
    logic [TAG_W-1:0]    tag;
    logic [63:0]         addend;
  } fau_disp_t;

  // ingress to synchronization unit
  typedef struct packed {
    logic [RID_W-1:0]       rid;
    logic [TAG_W-1:0]       tag;
    logic [BAR_W-1:0]       id;
    logic [BAR_COUNT_W-1:0] count;
  } fau_bar_req_t;

  // scheduler to store, ordered tag pipeline
  typedef enum logic [1:0] {
    LK_ACTIVATE = 2'd0,
    LK_MERGE    = 2'd1,
    LK_SNOOP    = 2'd2
  } fau_lookup_e;

  typedef struct packed {
    fau_lookup_e       kind;
    logic [LTE_W-1:0]  lte;
    logic [LINE_W-1:0] line;
    fau_size_e         size;
    logic [5:0]        offset;
    logic [63:0]       addend;
  } fau_lookup_t;

  typedef struct packed {
    fau_lookup_e      kind;
    logic [LTE_W-1:0] lte;
    logic             hit;
    logic             evicting;
    logic             no_way;
    logic             merged;
    logic             partial;
    logic [WAY_W-1:0] way;
  } fau_lookup_res_t;

  // store location
  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } fau_loc_t;

  typedef struct packed {
    logic [LTE_W-1:0] lte;
    fau_loc_t         loc;
  } fau_lte_loc_t;

  // scheduler to alu issue
  typedef struct packed {
    logic [ENTRY_W-1:0]  entry;
    logic [LTE_W-1:0]    lte;
    fau_loc_t            loc;
    logic [1:0]          wordpair;
    logic [REGION_W-1:0] region;
  } fau_issue_t;

  // one alu stage, seen by scheduler drain and store victim choice
  typedef struct packed {
    logic             valid;
    logic [LTE_W-1:0] lte;
    fau_loc_t         loc;
  } fau_alu_occ_t;

  parameter int unsigned ALU_OCC_STAGES = 4;

  // bank accesses
  typedef struct packed {
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] row;
  } fau_bank_addr_t;

  typedef struct packed {
    fau_bank_addr_t   addr;
    fau_loc_t         loc;
    logic [ROW_W-1:0] data;
  } fau_bank_wr_t;

  // fill beat, agent to store landing buffer
  typedef struct packed {
    logic [LTE_W-1:0]      lte;
    fau_loc_t              loc;
    logic [LINE_TAG_W-1:0] line_tag;
    logic                  beat;
    logic [BEAT_W-1:0]     data;
  } fau_fill_beat_t;

  // scheduler to agent
  typedef struct packed {
    logic [LTE_W-1:0]  lte;
    logic [LINE_W-1:0] line;
    logic [WAY_W-1:0]  way;
  } fau_readown_t;

  typedef struct packed {
    logic [LTE_W-1:0]  lte;
    logic [LINE_W-1:0] line;
  } fau_compack_t;

  typedef enum logic {
    SNP_MISS = 1'b0,
    SNP_HIT  = 1'b1
  } fau_snp_res_e;

  // outbound line data, store to agent
  typedef struct packed {
    logic              beat;
    logic [BEAT_W-1:0] data;
  } fau_line_beat_t;

  // synchronization events, in order through one queue
  typedef enum logic {
    EV_PARK  = 1'b0,
    EV_WRITE = 1'b1
  } fau_evt_e;

  // value is a park's compare value or a write's new row, whose changed 32-bit lanes are
  // marked in changed
  typedef struct packed {
    fau_evt_e             kind;
    fau_loc_t             loc;
    logic [RID_W-1:0]     rid;
    logic [TAG_W-1:0]     tag;
    fau_size_e            size;
    logic [5:0]           offset;
    logic [ROW_LANES-1:0] changed;
    logic [ROW_W-1:0]     value;
    logic [TIMEOUT_W-1:0] timeout;
  } fau_sync_evt_t;

  // bank mapping: word pair and set bit 0 pick the bank, set[5:1] and way the row
  function automatic fau_bank_addr_t fau_bank_of(fau_loc_t loc, logic [1:0] wordpair);
    fau_bank_addr_t a;
    a.bank = {wordpair, loc.set[0]};
    a.row  = {loc.set[SET_W-1:1], loc.way};
    return a;
  endfunction

  function automatic logic [SET_W-1:0] fau_set_of(logic [LINE_W-1:0] line);
    fau_set_of = line[SET_W-1:0];
  endfunction

  function automatic logic [LINE_TAG_W-1:0] fau_tag_of(logic [LINE_W-1:0] line);
    fau_tag_of = line[LINE_W-1:SET_W];
  endfunction

  // lowest set bit of a line table vector
  function automatic logic [LTE_W-1:0] fau_first_lte(logic [NUM_LTE-1:0] vec);
    logic [LTE_W-1:0] index;
    index = '0;
    for (int e = NUM_LTE - 1; e >= 0; e--) begin
      if (vec[e]) index = LTE_W'(e);
    end
    return index;
  endfunction

  function automatic logic fau_is_amo(fau_op_e op);
    return op <= OP_MAXU;
  endfunction

endpackage
