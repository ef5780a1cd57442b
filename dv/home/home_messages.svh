class home_request;
  int       agent;
  int       trk;
  home_op_e op;
  line_t    line;
  longint   queued_cycle = -1;
  longint   accept_cycle = -1;
  longint   first_beat_cycle = -1;
  longint   fill_cycle = -1;
  longint   order = -1;
  bit       accepted;
  bit       filled;
  bit       installed;
  bit       dropped;
  bit       grant_owned;
  bit [255:0] low;

  function string describe();
    return $sformatf("agent %0d trk %0d %s line %h", agent, trk,
                     op == HOME_OP_READ_OWN ? "ReadOwn" : "ReadShared", line);
  endfunction
endclass

class home_ack_msg;
  int     agent;
  line_t  line;
  longint due;
  longint ready_cycle = -1;
  bit     held;
  bit     raw;
endclass

class home_wb_msg;
  int         agent;
  line_t      line;
  bit         dirty;
  line_data_t data;
  longint     due;
  longint     ready_cycle = -1;
  bit         held;
endclass

class home_snp_answer;
  int         agent;
  int         id;
  line_t      line;
  home_snp_kind_e kind;
  bit         hit;
  bit         kept;
  line_data_t data;
  longint     due;
  longint     ready_cycle = -1;
  bit         held;
  bit         answered;
endclass

// one beat given to a channel as it stands, for error cases
class home_raw_beat;
  int           channel;
  home_req_t    req;
  home_ack_t    ack;
  home_wb_t     wb;
  home_snprsp_t snprsp;
endclass

typedef struct {
  int             agent;
  line_t          line;
  home_snp_kind_e kind;
  longint         cycle;
} home_snoop_take_t;

typedef struct {
  int     agent;
  int     id;
  longint cycle;
} home_snoop_show_t;

typedef struct {
  int                   lte;
  line_t                line;
  bit [HOME_AGENTS-1:0] targets;
  longint               cycle;
} home_snoop_job_seen_t;
