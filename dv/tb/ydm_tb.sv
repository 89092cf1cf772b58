// AXI port n as flat signals, named for cocotbext-axi (prefix s<n>_axi)
`define YDM_TB_AXI_PORT(n) \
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

// ports at or above NUM_PORTS are left unconnected, their outputs low
`define YDM_TB_AXI_CONNECT(n) \
  if (n < NUM_PORTS) begin : g_port``n \
    assign aw[n] = '{ \
      id: s``n``_axi_awid, \
      addr: s``n``_axi_awaddr, \
      len: s``n``_axi_awlen, \
      size: s``n``_axi_awsize, \
      burst: axi_burst_e'(s``n``_axi_awburst), \
      lock: s``n``_axi_awlock, \
      cache: s``n``_axi_awcache, \
      prot: s``n``_axi_awprot, \
      qos: s``n``_axi_awqos \
    }; \
    assign awvalid[n] = s``n``_axi_awvalid; \
    assign s``n``_axi_awready = awready[n]; \
    assign w[n] = '{data: s``n``_axi_wdata, strb: s``n``_axi_wstrb, last: s``n``_axi_wlast}; \
    assign wvalid[n] = s``n``_axi_wvalid; \
    assign s``n``_axi_wready = wready[n]; \
    assign s``n``_axi_bid = b[n].id; \
    assign s``n``_axi_bresp = b[n].resp; \
    assign s``n``_axi_bvalid = bvalid[n]; \
    assign bready[n] = s``n``_axi_bready; \
    assign ar[n] = '{ \
      id: s``n``_axi_arid, \
      addr: s``n``_axi_araddr, \
      len: s``n``_axi_arlen, \
      size: s``n``_axi_arsize, \
      burst: axi_burst_e'(s``n``_axi_arburst), \
      lock: s``n``_axi_arlock, \
      cache: s``n``_axi_arcache, \
      prot: s``n``_axi_arprot, \
      qos: s``n``_axi_arqos \
    }; \
    assign arvalid[n] = s``n``_axi_arvalid; \
    assign s``n``_axi_arready = arready[n]; \
    assign s``n``_axi_rid = r[n].id; \
    assign s``n``_axi_rdata = r[n].data; \
    assign s``n``_axi_rresp = r[n].resp; \
    assign s``n``_axi_rlast = r[n].last; \
    assign s``n``_axi_rvalid = rvalid[n]; \
    assign rready[n] = s``n``_axi_rready; \
  end else begin : g_unused``n \
    assign s``n``_axi_awready = 1'b0; \
    assign s``n``_axi_wready = 1'b0; \
    assign s``n``_axi_bid = '0; \
    assign s``n``_axi_bresp = '0; \
    assign s``n``_axi_bvalid = 1'b0; \
    assign s``n``_axi_arready = 1'b0; \
    assign s``n``_axi_rid = '0; \
    assign s``n``_axi_rdata = '0; \
    assign s``n``_axi_rresp = '0; \
    assign s``n``_axi_rlast = 1'b0; \
    assign s``n``_axi_rvalid = 1'b0; \
  end

module ydm_tb
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 4,
  parameter int unsigned NUM_PORTS = 6,
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input  logic clk_i,
  input  logic rst_ni,

  `YDM_TB_AXI_PORT(0)
  `YDM_TB_AXI_PORT(1)
  `YDM_TB_AXI_PORT(2)
  `YDM_TB_AXI_PORT(3)
  `YDM_TB_AXI_PORT(4)
  `YDM_TB_AXI_PORT(5)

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

  // phy interface, as at ydm_top
  output phy_cmd_t [NUM_CHANNELS-1:0][1:0]            phy_cmd_o,
  output logic     [NUM_CHANNELS-1:0]                 phy_wrdata_valid_o,
  output logic     [NUM_CHANNELS-1:0][PHY_DATA_W-1:0] phy_wrdata_o,
  output logic     [NUM_CHANNELS-1:0][PHY_MASK_W-1:0] phy_wrmask_o,
  input  logic     [NUM_CHANNELS-1:0]                 phy_rddata_valid_i,
  input  logic     [NUM_CHANNELS-1:0][PHY_DATA_W-1:0] phy_rddata_i,
  output logic     [NUM_CHANNELS-1:0]                 phy_freq_req_o,
  output logic     [NUM_CHANNELS-1:0][POINT_W-1:0]    phy_freq_point_o,
  output ratio_e   [NUM_CHANNELS-1:0]                 phy_freq_ratio_o,
  input  logic     [NUM_CHANNELS-1:0]                 phy_freq_ack_i,
  input  logic     [NUM_CHANNELS-1:0]                 phy_upd_req_i,
  output logic     [NUM_CHANNELS-1:0]                 phy_upd_ack_o,
  input  logic     [NUM_CHANNELS-1:0]                 phy_retrain_req_i,
  output logic     [NUM_CHANNELS-1:0]                 phy_retrain_ack_o,
  output logic     [NUM_CHANNELS-1:0]                 phy_init_start_o,
  input  logic     [NUM_CHANNELS-1:0]                 phy_init_done_i
);

  // packed per-port vectors, also read by the port monitors
  axi_ax_t [NUM_PORTS-1:0] aw;
  logic    [NUM_PORTS-1:0] awvalid;
  logic    [NUM_PORTS-1:0] awready;
  axi_w_t  [NUM_PORTS-1:0] w;
  logic    [NUM_PORTS-1:0] wvalid;
  logic    [NUM_PORTS-1:0] wready;
  axi_b_t  [NUM_PORTS-1:0] b;
  logic    [NUM_PORTS-1:0] bvalid;
  logic    [NUM_PORTS-1:0] bready;
  axi_ax_t [NUM_PORTS-1:0] ar;
  logic    [NUM_PORTS-1:0] arvalid;
  logic    [NUM_PORTS-1:0] arready;
  axi_r_t  [NUM_PORTS-1:0] r;
  logic    [NUM_PORTS-1:0] rvalid;
  logic    [NUM_PORTS-1:0] rready;

  `YDM_TB_AXI_CONNECT(0)
  `YDM_TB_AXI_CONNECT(1)
  `YDM_TB_AXI_CONNECT(2)
  `YDM_TB_AXI_CONNECT(3)
  `YDM_TB_AXI_CONNECT(4)
  `YDM_TB_AXI_CONNECT(5)

  // the random initial value of clk_i can look like a rising edge at time 0, before any reset
  // edge, so the core clock is held low until clk_i has fallen once
  logic clk_run = 1'b0;
  logic core_clk;

  always @(negedge clk_i) clk_run <= 1'b1;

  assign core_clk = clk_i & clk_run;

  ydm_top #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_PORTS   (NUM_PORTS),
    .RDQ_DEPTH   (RDQ_DEPTH),
    .WRQ_DEPTH   (WRQ_DEPTH)
  ) u_top (
    .clk_i             (core_clk),
    .rst_ni            (rst_ni),
    .s_axi_aw_i        (aw),
    .s_axi_awvalid_i   (awvalid),
    .s_axi_awready_o   (awready),
    .s_axi_w_i         (w),
    .s_axi_wvalid_i    (wvalid),
    .s_axi_wready_o    (wready),
    .s_axi_b_o         (b),
    .s_axi_bvalid_o    (bvalid),
    .s_axi_bready_i    (bready),
    .s_axi_ar_i        (ar),
    .s_axi_arvalid_i   (arvalid),
    .s_axi_arready_o   (arready),
    .s_axi_r_o         (r),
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
    .phy_wrdata_o      (phy_wrdata_o),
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

`undef YDM_TB_AXI_PORT
`undef YDM_TB_AXI_CONNECT
