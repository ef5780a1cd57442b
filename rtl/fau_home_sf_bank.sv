module fau_home_sf_bank
  import fau_home_pkg::*;
(
    input logic clk,

    input logic                                                 read,
    input logic           [  HOME_ROW_W-1:0]                    row,
    input logic           [HOME_SF_WAYS-1:0]                    tag_write,
    input logic           [HOME_SF_WAYS-1:0]                    vec_write,
    input home_sf_state_e [HOME_SF_WAYS-1:0]                    wdata_state,
    input logic           [HOME_SF_WAYS-1:0][HOME_SF_TAG_W-1:0] wdata_tag,
    input logic           [HOME_SF_WAYS-1:0][  HOME_AGENTS-1:0] wdata_holders,

    output home_sf_state_e [HOME_SF_WAYS-1:0]                    rdata_state,
    output logic           [HOME_SF_WAYS-1:0][HOME_SF_TAG_W-1:0] rdata_tag,
    output logic           [HOME_SF_WAYS-1:0][  HOME_AGENTS-1:0] rdata_holders
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned STATE_W = $bits(home_sf_state_e);

  for (genvar w = 0; w < HOME_SF_WAYS; w++) begin : g_way
    logic [WORD_W-1:0] tag_wdata;
    // the macro is wider than tag and state
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_W-1:0] tag_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // tag and state
    assign tag_wdata = WORD_W'({wdata_state[w], wdata_tag[w]});

    fau_ram_1p #(
        .DEPTH(HOME_SF_ROWS),
        .WIDTH(WORD_W)
    ) u_tag_ram (
        .clk  (clk),
        .ce   (read || tag_write[w]),
        .we   (tag_write[w]),
        .addr (row),
        .wdata(tag_wdata),
        .rdata(tag_rdata)
    );

    assign rdata_tag[w]   = tag_rdata[HOME_SF_TAG_W-1:0];
    assign rdata_state[w] = home_sf_state_e'(tag_rdata[HOME_SF_TAG_W+:STATE_W]);

    // presence vector
    fau_ram_1p #(
        .DEPTH(HOME_SF_ROWS),
        .WIDTH(HOME_AGENTS)
    ) u_vec_ram (
        .clk  (clk),
        .ce   (read || vec_write[w]),
        .we   (vec_write[w]),
        .addr (row),
        .wdata(wdata_holders[w]),
        .rdata(rdata_holders[w])
    );
  end

endmodule
