// AXI port n as flat signals, named for cocotbext-axi (prefix s<n>_axi)
`define YDM_GLS_AXI_PORT(n) \
  input  logic [AXI_ID_W-1:0]   s``n``_axi_awid, \
  input  logic [AXI_ADDR_W-1:0] s``n``_axi_awaddr, \
  input  logic [AXI_LEN_W-1:0]  s``n``_axi_awlen, \
  input  logic [2:0]            s``n``_axi_awsize, \
  input  logic [1:0]            s``n``_axi_awburst, \
  input  logic                  s``n``_axi_awlock, \
  input  logic [3:0]            s``n``_axi_awcache, \
  input  logic [2:0]            s``n``_axi_awprot, \
  input  logic [3:0]            s``n``_axi_awqos, \
  input  logic                  s``n``_axi_awvalid, \
  output logic                  s``n``_axi_awready, \
  input  logic [AXI_DATA_W-1:0] s``n``_axi_wdata, \
  input  logic [AXI_STRB_W-1:0] s``n``_axi_wstrb, \
  input  logic                  s``n``_axi_wlast, \
  input  logic                  s``n``_axi_wvalid, \
  output logic                  s``n``_axi_wready, \
  output logic [AXI_ID_W-1:0]   s``n``_axi_bid, \
  output logic [1:0]            s``n``_axi_bresp, \
  output logic                  s``n``_axi_bvalid, \
  input  logic                  s``n``_axi_bready, \
  input  logic [AXI_ID_W-1:0]   s``n``_axi_arid, \
  input  logic [AXI_ADDR_W-1:0] s``n``_axi_araddr, \
  input  logic [AXI_LEN_W-1:0]  s``n``_axi_arlen, \
  input  logic [2:0]            s``n``_axi_arsize, \
  input  logic [1:0]            s``n``_axi_arburst, \
  input  logic                  s``n``_axi_arlock, \
  input  logic [3:0]            s``n``_axi_arcache, \
  input  logic [2:0]            s``n``_axi_arprot, \
  input  logic [3:0]            s``n``_axi_arqos, \
  input  logic                  s``n``_axi_arvalid, \
  output logic                  s``n``_axi_arready, \
  output logic [AXI_ID_W-1:0]   s``n``_axi_rid, \
  output logic [AXI_DATA_W-1:0] s``n``_axi_rdata, \
  output logic [1:0]            s``n``_axi_rresp, \
  output logic                  s``n``_axi_rlast, \
  output logic                  s``n``_axi_rvalid, \
  input  logic                  s``n``_axi_rready,

// slices of the per-port vectors, first struct member most significant
`define YDM_GLS_AXI_CONNECT(n) \
  assign aw_port[n*AX_W+:AX_W] = {s``n``_axi_awid, s``n``_axi_awaddr, s``n``_axi_awlen, \
                                  s``n``_axi_awsize, s``n``_axi_awburst, s``n``_axi_awlock, \
                                  s``n``_axi_awcache, s``n``_axi_awprot, s``n``_axi_awqos}; \
  assign aw[n*AX_W+:AX_W] = aw_port[n*AX_W+:AX_W] & {AX_W{awvalid[n]}}; \
  assign awvalid[n] = s``n``_axi_awvalid; \
  assign s``n``_axi_awready = awready[n]; \
  assign w_port[n*W_W+:W_W] = {s``n``_axi_wdata, s``n``_axi_wstrb, s``n``_axi_wlast}; \
  assign w[n*W_W+:W_W] = w_port[n*W_W+:W_W] & {W_W{wvalid[n]}}; \
  assign wvalid[n] = s``n``_axi_wvalid; \
  assign s``n``_axi_wready = wready[n]; \
  assign {s``n``_axi_bid, s``n``_axi_bresp} = b_port[n*B_W+:B_W]; \
  assign b[n*B_W+:B_W] = b_port[n*B_W+:B_W] & {B_W{bvalid[n]}}; \
  assign s``n``_axi_bvalid = bvalid[n]; \
  assign bready[n] = s``n``_axi_bready; \
  assign ar_port[n*AX_W+:AX_W] = {s``n``_axi_arid, s``n``_axi_araddr, s``n``_axi_arlen, \
                                  s``n``_axi_arsize, s``n``_axi_arburst, s``n``_axi_arlock, \
                                  s``n``_axi_arcache, s``n``_axi_arprot, s``n``_axi_arqos}; \
  assign ar[n*AX_W+:AX_W] = ar_port[n*AX_W+:AX_W] & {AX_W{arvalid[n]}}; \
  assign arvalid[n] = s``n``_axi_arvalid; \
  assign s``n``_axi_arready = arready[n]; \
  assign {s``n``_axi_rid, s``n``_axi_rdata, s``n``_axi_rresp, s``n``_axi_rlast} = \
    r_port[n*R_W+:R_W]; \
  assign r[n*R_W+:R_W] = r_port[n*R_W+:R_W] & {R_W{rvalid[n]}}; \
  assign s``n``_axi_rvalid = rvalid[n]; \
  assign rready[n] = s``n``_axi_rready;

// Icarus does not pass a netlist port's value to an array of packed structs, so this
// wrapper of the small build's netlist keeps the names of dv/tb/ydm_tb.sv on plain vectors.
module ydm_gls_tb
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 1,
  parameter int unsigned NUM_PORTS = 2
) (
  input  logic clk_i,
  input  logic rst_ni,

  `YDM_GLS_AXI_PORT(0)
  `YDM_GLS_AXI_PORT(1)

  // apb4, named for cocotbext-apb (prefix apb)
  input  logic                    apb_psel,
  input  logic                    apb_penable,
  input  logic                    apb_pwrite,
  input  logic [APB_ADDR_W-1:0]   apb_paddr,
  input  logic [APB_DATA_W-1:0]   apb_pwdata,
  input  logic [APB_DATA_W/8-1:0] apb_pstrb,
  input  logic [2:0]              apb_pprot,
  output logic [APB_DATA_W-1:0]   apb_prdata,
  output logic                    apb_pready,
  output logic                    apb_pslverr,
  output logic                    irq_o,

  // phy interface
  output logic [NUM_CHANNELS*2*$bits(phy_cmd_t)-1:0] phy_cmd_o,
  output logic [NUM_CHANNELS-1:0]                    phy_wrdata_valid_o,
  output logic [NUM_CHANNELS*PHY_DATA_W-1:0]         phy_wrdata_o,
  output logic [NUM_CHANNELS*PHY_MASK_W-1:0]         phy_wrmask_o,
  input  logic [NUM_CHANNELS-1:0]                    phy_rddata_valid_i,
  input  logic [NUM_CHANNELS*PHY_DATA_W-1:0]         phy_rddata_i,
  output logic [NUM_CHANNELS-1:0]                    phy_freq_req_o,
  output logic [NUM_CHANNELS*POINT_W-1:0]            phy_freq_point_o,
  output logic [NUM_CHANNELS*$bits(ratio_e)-1:0]     phy_freq_ratio_o,
  input  logic [NUM_CHANNELS-1:0]                    phy_freq_ack_i,
  input  logic [NUM_CHANNELS-1:0]                    phy_upd_req_i,
  output logic [NUM_CHANNELS-1:0]                    phy_upd_ack_o,
  input  logic [NUM_CHANNELS-1:0]                    phy_retrain_req_i,
  output logic [NUM_CHANNELS-1:0]                    phy_retrain_ack_o,
  output logic [NUM_CHANNELS-1:0]                    phy_init_start_o,
  input  logic [NUM_CHANNELS-1:0]                    phy_init_done_i
);

  localparam int unsigned AX_W = $bits(axi_ax_t);
  localparam int unsigned W_W = $bits(axi_w_t);
  localparam int unsigned B_W = $bits(axi_b_t);
  localparam int unsigned R_W = $bits(axi_r_t);

  // per-port vectors, also read by the port monitors
  logic [NUM_PORTS*AX_W-1:0] aw;
  logic [   NUM_PORTS-1:0] awvalid;
  logic [   NUM_PORTS-1:0] awready;
  logic [ NUM_PORTS*W_W-1:0] w;
  logic [   NUM_PORTS-1:0] wvalid;
  logic [   NUM_PORTS-1:0] wready;
  logic [ NUM_PORTS*B_W-1:0] b;
  logic [   NUM_PORTS-1:0] bvalid;
  logic [   NUM_PORTS-1:0] bready;
  logic [NUM_PORTS*AX_W-1:0] ar;
  logic [   NUM_PORTS-1:0] arvalid;
  logic [   NUM_PORTS-1:0] arready;
  logic [ NUM_PORTS*R_W-1:0] r;
  logic [   NUM_PORTS-1:0] rvalid;
  logic [   NUM_PORTS-1:0] rready;

  // The monitors read every port's payload of a channel in one vector, so a payload is
  // shown to them only while its valid is asserted. On Icarus a port's response flops
  // stay X until the port first answers, and the AXI masters drive their payloads X
  // until their first transfer. The netlist still receives the request payloads as
  // driven.
  logic [NUM_PORTS*AX_W-1:0] aw_port;
  logic [ NUM_PORTS*W_W-1:0] w_port;
  logic [ NUM_PORTS*B_W-1:0] b_port;
  logic [NUM_PORTS*AX_W-1:0] ar_port;
  logic [ NUM_PORTS*R_W-1:0] r_port;

  `YDM_GLS_AXI_CONNECT(0)
  `YDM_GLS_AXI_CONNECT(1)

  // same clock gate as dv/tb/ydm_tb.sv
  logic clk_run = 1'b0;
  logic core_clk;

  always @(negedge clk_i) clk_run <= 1'b1;

  assign core_clk = clk_i & clk_run;

  // A masked byte of write data may be X, for example a byte of a write data buffer
  // entry that no strobe has written. The PHY model reads the data of a whole cycle, so
  // masked bytes reach it as zero. An unknown bit in an unmasked byte or in the mask
  // still fails the test.
  logic [NUM_CHANNELS*PHY_DATA_W-1:0] phy_wrdata;

  for (genvar lane = 0; lane < NUM_CHANNELS * PHY_MASK_W; lane++) begin : g_wrdata_lane
    assign phy_wrdata_o[8*lane+:8] = phy_wrdata[8*lane+:8] & {8{~phy_wrmask_o[lane]}};
  end

  ydm_top u_top (
    .clk_i             (core_clk),
    .rst_ni            (rst_ni),
    .s_axi_aw_i        (aw_port),
    .s_axi_awvalid_i   (awvalid),
    .s_axi_awready_o   (awready),
    .s_axi_w_i         (w_port),
    .s_axi_wvalid_i    (wvalid),
    .s_axi_wready_o    (wready),
    .s_axi_b_o         (b_port),
    .s_axi_bvalid_o    (bvalid),
    .s_axi_bready_i    (bready),
    .s_axi_ar_i        (ar_port),
    .s_axi_arvalid_i   (arvalid),
    .s_axi_arready_o   (arready),
    .s_axi_r_o         (r_port),
    .s_axi_rvalid_o    (rvalid),
    .s_axi_rready_i    (rready),
    .psel_i            (apb_psel),
    .penable_i         (apb_penable),
    .pwrite_i          (apb_pwrite),
    .paddr_i           (apb_paddr),
    .pwdata_i          (apb_pwdata),
    .pstrb_i           (apb_pstrb),
    .pprot_i           (apb_pprot),
    .prdata_o          (apb_prdata),
    .pready_o          (apb_pready),
    .pslverr_o         (apb_pslverr),
    .irq_o             (irq_o),
    .phy_cmd_o         (phy_cmd_o),
    .phy_wrdata_valid_o(phy_wrdata_valid_o),
    .phy_wrdata_o      (phy_wrdata),
    .phy_wrmask_o      (phy_wrmask_o),
    .phy_rddata_valid_i(phy_rddata_valid_i),
    .phy_rddata_i      (phy_rddata_i),
    .phy_freq_req_o    (phy_freq_req_o),
    .phy_freq_point_o  (phy_freq_point_o),
    .phy_freq_ratio_o  (phy_freq_ratio_o),
    .phy_freq_ack_i    (phy_freq_ack_i),
    .phy_upd_req_i     (phy_upd_req_i),
    .phy_upd_ack_o     (phy_upd_ack_o),
    .phy_retrain_req_i (phy_retrain_req_i),
    .phy_retrain_ack_o (phy_retrain_ack_o),
    .phy_init_start_o  (phy_init_start_o),
    .phy_init_done_i   (phy_init_done_i)
  );

endmodule

`undef YDM_GLS_AXI_PORT
`undef YDM_GLS_AXI_CONNECT
