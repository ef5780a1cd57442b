module fau_store_fill
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           fill_valid,
    input  fau_fill_beat_t fill,
    output logic           fill_ready,

    output fau_loc_t pend_loc,
    input  logic     pend,

    output logic [ NUM_BANKS-1:0]            bank_req,
    output logic [BANK_ROW_W-1:0]            bank_row,
    output logic [ NUM_BANKS-1:0][ROW_W-1:0] bank_wdata,
    input  logic [ NUM_BANKS-1:0]            bank_gnt,

    output logic                      install_valid,
    output fau_loc_t                  install_loc,
    output logic     [LINE_TAG_W-1:0] install_tag,
    output logic     [     LTE_W-1:0] install_lte
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned WORDPAIRS = 4;
  localparam int unsigned LINE_BITS = 2 * BEAT_W;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic [LTE_W-1:0]      lte;
    fau_loc_t              loc;
    logic [LINE_TAG_W-1:0] line_tag;
  } slot_hdr_t;

  logic      [  COUNT_W-1:0] count_q;
  logic                      up_q;
  logic                      wr_q;
  logic                      rd_q;
  logic                      writing_q;
  logic                      done_q;
  logic      [WORDPAIRS-1:0] need_q;
  slot_hdr_t                 hdr_q      [SLOTS];
  logic      [LINE_BITS-1:0] data_q     [SLOTS];

  logic                      accept;
  logic                      line_in;
  logic                      start;
  logic      [WORDPAIRS-1:0] granted_wp;
  logic      [WORDPAIRS-1:0] need_next;

  // beat intake, lines install in arrival order
  // no beat is taken while the buffer is in reset
  assign fill_ready = up_q && (count_q != COUNT_W'(SLOTS));
  assign accept     = fill_valid && fill_ready;
  assign line_in    = accept && fill.beat;

  always_ff @(posedge clk) begin
    if (accept && !fill.beat) begin
      hdr_q[wr_q] <= '{lte: fill.lte, loc: fill.loc, line_tag: fill.line_tag};
      data_q[wr_q][0+:BEAT_W] <= fill.data;
    end
    if (accept && fill.beat) data_q[wr_q][BEAT_W+:BEAT_W] <= fill.data;
  end

  // head waits for its victim read-out
  assign pend_loc = hdr_q[rd_q].loc;
  assign start    = (count_q != '0) && !writing_q && !done_q && !pend;

  // row writes, two banks per beat
  always_comb begin
    bank_req = '0;
    bank_row = {hdr_q[rd_q].loc.set[SET_W-1:1], hdr_q[rd_q].loc.way};
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_wdata[b] = data_q[rd_q][(b>>1)*ROW_W+:ROW_W];
    end
    for (int wp = 0; wp < WORDPAIRS; wp++) begin
      if (writing_q && need_q[wp]) bank_req[{wp[1:0], hdr_q[rd_q].loc.set[0]}] = 1'b1;
      granted_wp[wp] = bank_gnt[{wp[1:0], hdr_q[rd_q].loc.set[0]}];
    end
  end

  assign need_next = need_q & ~granted_wp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      up_q      <= 1'b0;
      wr_q      <= 1'b0;
      rd_q      <= 1'b0;
      writing_q <= 1'b0;
      done_q    <= 1'b0;
      need_q    <= '0;
    end else begin
      up_q <= 1'b1;
      if (line_in) wr_q <= !wr_q;
      if (line_in && !done_q) count_q <= count_q + 1'b1;
      if (!line_in && done_q) count_q <= count_q - 1'b1;

      if (start) begin
        writing_q <= 1'b1;
        need_q    <= '1;
      end else if (writing_q) begin
        need_q <= need_next;
        if (need_next == '0) begin
          writing_q <= 1'b0;
          done_q    <= 1'b1;
        end
      end

      if (done_q) begin
        done_q <= 1'b0;
        rd_q   <= !rd_q;
      end
    end
  end

  // install one cycle after the last row write
  assign install_valid = done_q;
  assign install_loc   = hdr_q[rd_q].loc;
  assign install_tag   = hdr_q[rd_q].line_tag;
  assign install_lte   = hdr_q[rd_q].lte;

endmodule
