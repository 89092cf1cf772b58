`include "ydm_assert.svh"

module ydm_ram_regfile_asap7 #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 512
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // macro choice, by area for the depth
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_waddr;
  logic [MACRO_ADDR_W-1:0] macro_raddr;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [PADDED_WIDTH-1:0] padded_wdata;
  logic [ROWS-1:0][PADDED_WIDTH-1:0] row_rdata;

  assign padded_wdata = PADDED_WIDTH'(wdata_i);

  // address split
  if (ROWS > 1) begin : g_rows
    assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
    assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
    assign write_row   = waddr_i[ADDR_W-1:MACRO_ADDR_W];
    assign read_row    = raddr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_single_row
    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);
    assign write_row   = '0;
    assign read_row    = '0;
  end

  // macro array
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic write_enable;
    logic read_enable;

    assign write_enable = we_i && (write_row == ROW_W'(row));
    assign read_enable  = re_i && (read_row == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [MACRO_WIDTH-1:0] macro_wdata;
      logic [MACRO_WIDTH-1:0] macro_rdata;

      assign macro_wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata),
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata),
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata),
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  // The macros hold rdata_out while ren_in is low, so the row select is held too.
  if (ROWS > 1) begin : g_row_select
    logic [ROW_W-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_single_output
    assign rdata_o = row_rdata[0][WIDTH-1:0];
  end

  // checks
  `YDM_ASSERT_INIT(depth_valid_a, DEPTH >= 2)

endmodule
