`timescale 1ns / 1ps

module ydm_gls_x
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1,
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned CYCLES = 400
);

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Icarus does not pass a netlist port's value to an array of packed structs,
  // so the harness uses plain vectors. A command slot's valid bit is its top bit.
  localparam int unsigned CMD_W = $bits(phy_cmd_t);

  // inputs held idle
  logic [  NUM_PORTS*$bits(axi_ax_t)-1:0]                 ax = '0;
  logic [   NUM_PORTS*$bits(axi_w_t)-1:0]                 w = '0;
  logic [                  NUM_PORTS-1:0]                 port_low = '0;
  logic [               NUM_CHANNELS-1:0]                 chan_low = '0;
  logic [               NUM_CHANNELS-1:0][PHY_DATA_W-1:0] rddata = '0;
  logic                                                   psel = 1'b0;
  logic                                                   penable = 1'b0;

  // outputs
  logic [                  NUM_PORTS-1:0]                 awready;
  logic [                  NUM_PORTS-1:0]                 wready;
  logic [   NUM_PORTS*$bits(axi_b_t)-1:0]                 b;
  logic [                  NUM_PORTS-1:0]                 bvalid;
  logic [                  NUM_PORTS-1:0]                 arready;
  logic [   NUM_PORTS*$bits(axi_r_t)-1:0]                 r;
  logic [                  NUM_PORTS-1:0]                 rvalid;
  logic [                 APB_DATA_W-1:0]                 prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  logic                                                   irq;
  logic [       NUM_CHANNELS*2*CMD_W-1:0]                 cmd;
  logic [               NUM_CHANNELS-1:0]                 wrdata_valid;
  logic [               NUM_CHANNELS-1:0][PHY_DATA_W-1:0] wrdata;
  logic [               NUM_CHANNELS-1:0][PHY_MASK_W-1:0] wrmask;
  logic [               NUM_CHANNELS-1:0]                 freq_req;
  logic [               NUM_CHANNELS-1:0][   POINT_W-1:0] freq_point;
  logic [NUM_CHANNELS*$bits(ratio_e)-1:0]                 freq_ratio;
  logic [               NUM_CHANNELS-1:0]                 upd_ack;
  logic [               NUM_CHANNELS-1:0]                 retrain_ack;
  logic [               NUM_CHANNELS-1:0]                 init_start;

  // netlist of the small build, which keeps no parameters
  ydm_top u_top (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axi_aw_i        (ax),
      .s_axi_awvalid_i   (port_low),
      .s_axi_awready_o   (awready),
      .s_axi_w_i         (w),
      .s_axi_wvalid_i    (port_low),
      .s_axi_wready_o    (wready),
      .s_axi_b_o         (b),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (port_low),
      .s_axi_ar_i        (ax),
      .s_axi_arvalid_i   (port_low),
      .s_axi_arready_o   (arready),
      .s_axi_r_o         (r),
      .s_axi_rvalid_o    (rvalid),
      .s_axi_rready_i    (port_low),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (1'b0),
      .paddr_i           ('0),
      .pwdata_i          ('0),
      .pstrb_i           ('0),
      .pprot_i           ('0),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
      .phy_cmd_o         (cmd),
      .phy_wrdata_valid_o(wrdata_valid),
      .phy_wrdata_o      (wrdata),
      .phy_wrmask_o      (wrmask),
      .phy_rddata_valid_i(chan_low),
      .phy_rddata_i      (rddata),
      .phy_freq_req_o    (freq_req),
      .phy_freq_point_o  (freq_point),
      .phy_freq_ratio_o  (freq_ratio),
      .phy_freq_ack_i    (chan_low),
      .phy_upd_req_i     (chan_low),
      .phy_upd_ack_o     (upd_ack),
      .phy_retrain_req_i (chan_low),
      .phy_retrain_ack_o (retrain_ack),
      .phy_init_start_o  (init_start),
      .phy_init_done_i   (chan_low)
  );

  // control outputs
  logic [NUM_CHANNELS-1:0][1:0] cmd_valid;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    for (genvar s = 0; s < 2; s++) begin : g_slot
      assign cmd_valid[c][s] = cmd[(2*c+s+1)*CMD_W-1];
    end
  end

  // Icarus 13 finds an unknown bit in any concatenation given to $isunknown, so
  // the outputs are reduced with an xor instead.
  task automatic check(input int cycle);
    if ((^{awready, wready, bvalid, arready, rvalid, pready, irq}) === 1'bx) begin
      $fatal(1, "cycle %0d: aw %b w %b b %b ar %b r %b pready %b irq %b unknown", cycle, awready,
             wready, bvalid, arready, rvalid, pready, irq);
    end
    if ((^{cmd_valid, wrdata_valid, freq_req, upd_ack, retrain_ack, init_start}) === 1'bx) begin
      $fatal(1, "cycle %0d: cmd %b wrdata %b freq %b upd %b retrain %b init %b unknown", cycle,
             cmd_valid, wrdata_valid, freq_req, upd_ack, retrain_ack, init_start);
    end
  endtask

  int apb_reads = 0;

  // The flops and the reset start at X. A flop model resets only on an edge of
  // its reset pin, so reset falls before the first clock edge. It is released
  // after four clocks, and the outputs are then checked every cycle, across one
  // APB read.
  initial begin
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check(cycle);
      if (cycle == 100) begin
        psel = 1'b1;
      end else if (psel && !penable) begin
        penable = 1'b1;
      end else if (penable && pready) begin
        psel = 1'b0;
        penable = 1'b0;
        apb_reads++;
      end
    end
    if (apb_reads != 1) begin
      $fatal(1, "the APB read did not complete");
    end
    $display("control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
