module fau_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam int unsigned MACRO_ADDR_W = 8;

  // a shallower array takes the low rows of the macro
  logic [MACRO_ADDR_W-1:0] macro_addr;
  assign macro_addr = MACRO_ADDR_W'(addr);

  if (DEPTH <= 256 && WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk   (clk),
        .ce_in (ce),
        .we_in (we),
        .addr_in(macro_addr),
        .wd_in (wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH <= 128 && WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk   (clk),
        .ce_in (ce),
        .we_in (we),
        .addr_in($clog2(128)'(addr)),
        .wd_in (wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH <= 256 && WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk   (clk),
        .ce_in (ce),
        .we_in (we),
        .addr_in(macro_addr),
        .wd_in (wdata),
        .rd_out(rdata)
    );
  end else begin : g_unsupported
    $error("fau_ram_1p: no SRAM macro for depth %0d, width %0d", DEPTH, WIDTH);
  end
`else
  // read data holds until the next read, as the macro does
  logic [WIDTH-1:0] mem_q[DEPTH];
  always_ff @(posedge clk) begin
    if (ce && we) mem_q[addr] <= wdata;
    if (ce && !we) rdata <= mem_q[addr];
  end
`endif

endmodule
