`include "ydm_assert.svh"

module ydm_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 512
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
`ifdef YDM_ASAP7_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // A read of the word written in the same cycle returns the old word here, but
  // the macros leave it undefined, so callers must not use that read data.
  if (USE_MACROS) begin : g_macro
    ydm_ram_regfile_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_regfile (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // checks, the reset input only disables them while the caller is in reset
  `YDM_ASSERT_INIT(depth_valid_a, DEPTH >= 2)
  `YDM_ASSERT_INIT(width_valid_a, WIDTH >= 1)
  if (2 ** ADDR_W > DEPTH) begin : g_addr_check
    `YDM_ASSERT_CLK(write_addr_range_a, we_i |-> waddr_i < ADDR_W'(DEPTH), clk_i, rst_ni)
    `YDM_ASSERT_CLK(read_addr_range_a, re_i |-> raddr_i < ADDR_W'(DEPTH), clk_i, rst_ni)
  end
  `YDM_ASSERT_CLK(write_known_a, !$isunknown(we_i), clk_i, rst_ni)
  `YDM_ASSERT_CLK(read_known_a, !$isunknown(re_i), clk_i, rst_ni)

endmodule
