module fau_agent_queue #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 51,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);

  logic [     PTR_W-1:0] wr_ptr_q;
  logic [     PTR_W-1:0] rd_ptr_q;
  logic [     CNT_W-1:0] stored_q;
  logic                  read_q;
  logic [HEAD_CNT_W-1:0] head_count_q;
  logic [     WIDTH-1:0] head_q       [HEAD_DEPTH];
  logic [     WIDTH-1:0] ram_rdata;
  logic                  push;
  logic                  pop;
  logic                  read;
  logic [HEAD_CNT_W-1:0] head_left;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready = (stored_q != CNT_W'(DEPTH));
  assign push = push_valid && push_ready;
  assign pop_valid = (head_count_q != '0);
  assign pop_data = head_q[0];
  assign pop = pop_valid && pop_ready;

  // a read is issued only if the head has room for its data in the next cycle
  assign head_left = head_count_q - HEAD_CNT_W'(pop);
  assign read = (stored_q != '0) && ((head_left + HEAD_CNT_W'(read_q)) < HEAD_CNT_W'(HEAD_DEPTH));

  fau_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr_q),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(wr_ptr_q),
      .wdata(push_data)
  );

  // pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      read_q       <= 1'b0;
      head_count_q <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (read) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push != read) stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      read_q <= read;
      if (read_q || pop) head_count_q <= head_left + HEAD_CNT_W'(read_q);
    end
  end

  // head buffer, slot 0 is the oldest
  always_ff @(posedge clk) begin
    if (pop) head_q[0] <= head_q[1];
    if (read_q) head_q[head_left[0]] <= ram_rdata;
  end

endmodule
