module fau_sync_pick #(
    parameter int unsigned N = 256,
    parameter bit STICKY = 1'b0,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             used,
    output logic             pick_valid_q,
    output logic [IDX_W-1:0] pick_idx_q
);

  logic [    N-1:0] eligible;
  logic [    N-1:0] eligible_high;
  logic             low_valid;
  logic [IDX_W-1:0] low_idx;
  logic             high_valid;
  logic [IDX_W-1:0] high_idx;
  logic             keep;
  logic             next_valid;
  logic [IDX_W-1:0] next_idx;

  // balanced tree, so depth is log2(N) muxes
  function automatic logic [IDX_W:0] first_set(logic [N-1:0] bits);
    logic [    N-1:0] node_valid;
    logic [IDX_W-1:0] node_idx   [N];
    node_valid = bits;
    for (int node = 0; node < N; node++) node_idx[node] = '0;
    for (int level = 0; level < IDX_W; level++) begin
      for (int node = 0; node < (N >> (level + 1)); node++) begin
        if (node_valid[2*node]) begin
          node_idx[node] = node_idx[2*node];
        end else begin
          node_idx[node] = node_idx[2*node+1] | IDX_W'(1 << level);
        end
        node_valid[node] = node_valid[2*node] | node_valid[2*node+1];
      end
    end
    return {node_valid[0], node_idx[0]};
  endfunction

  // the search starts above the current pick and skips it, so a pick used
  // in this cycle is never offered again from the stale request vector
  always_comb begin
    eligible = req;
    if (pick_valid_q) eligible[pick_idx_q] = 1'b0;
    for (int i = 0; i < N; i++) eligible_high[i] = eligible[i] && (IDX_W'(i) > pick_idx_q);
  end

  assign {low_valid, low_idx} = first_set(eligible);
  assign {high_valid, high_idx} = first_set(eligible_high);

  // a sticky pick stays on an unused entry that is still requesting
  assign keep = STICKY && pick_valid_q && req[pick_idx_q] && !used;
  assign next_valid = keep || low_valid;
  assign next_idx = keep ? pick_idx_q : (high_valid ? high_idx : low_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
    end else begin
      pick_valid_q <= next_valid;
      if (next_valid) pick_idx_q <= next_idx;
    end
  end

endmodule
