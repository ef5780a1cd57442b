module fau_ram_1r1w #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef SYNTHESIS
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PAD_W = SLICES * SLICE_W;

  logic [PAD_W-1:0] wdata_pad;
  logic [PAD_W-1:0] rdata_pad;

  assign wdata_pad = PAD_W'(wdata);
  assign rdata = rdata_pad[WIDTH-1:0];

  // slices of 64 bits side by side, the top slice padded, and a shallower array in the low rows
  if (DEPTH > 64 && DEPTH <= 128) begin : g_128
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in ($clog2(128)'(raddr)),
          .rdata_out(rdata_pad[s*SLICE_W+:SLICE_W]),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in ($clog2(128)'(waddr)),
          .wdata_in (wdata_pad[s*SLICE_W+:SLICE_W]),
          .wmask_in ({SLICE_W{1'b1}})
      );
    end
  end else if (DEPTH <= 64) begin : g_64
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in ($clog2(64)'(raddr)),
          .rdata_out(rdata_pad[s*SLICE_W+:SLICE_W]),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in ($clog2(64)'(waddr)),
          .wdata_in (wdata_pad[s*SLICE_W+:SLICE_W]),
          .wmask_in ({SLICE_W{1'b1}})
      );
    end
  end else begin : g_unsupported
    $error("fau_ram_1r1w: no register file macro for depth %0d, width %0d", DEPTH, WIDTH);
  end
`else
  // a read of the row written in the same cycle returns the old data
  logic [WIDTH-1:0] mem_q[DEPTH];
  always_ff @(posedge clk) begin
    if (we) mem_q[waddr] <= wdata;
    if (re) rdata <= mem_q[raddr];
  end
`endif

endmodule
