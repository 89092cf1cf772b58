module tb_port
  import ydm_pkg::*;
#(
    parameter int unsigned PORT_INDEX   = 1,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // axi slave, named for cocotbext-axi
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [ AXI_QOS_W-1:0] s_axi_awqos,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [ AXI_QOS_W-1:0] s_axi_arqos,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // configuration
    input logic                   cfg_state,
    input logic                   interleave_dis,
    input logic [PIECE_POS_W-1:0] chan_pos0,
    input logic [PIECE_POS_W-1:0] chan_pos1,
    input logic [PIECE_POS_W-1:0] bg_pos0,
    input logic [PIECE_POS_W-1:0] bg_pos1,
    input logic [PIECE_POS_W-1:0] ba_pos0,
    input logic [PIECE_POS_W-1:0] ba_pos1,
    input logic [PIECE_POS_W-1:0] col_pos,
    input logic [PIECE_POS_W-1:0] row_pos,
    input logic [     BANK_W-1:0] xor_en,
    input logic [PIECE_POS_W-1:0] xor_pos0,
    input logic [PIECE_POS_W-1:0] xor_pos1,
    input logic [PIECE_POS_W-1:0] xor_pos2,
    input logic [PIECE_POS_W-1:0] xor_pos3,
    input logic [ MEM_SIZE_W-1:0] mem_size_mb,
    input logic                   ecc_en,
    input logic [PIECE_POS_W-1:0] colhi_pos,

    // read stream
    output logic                   rd_req_valid,
    output logic [     CHAN_W-1:0] rd_req_chan,
    output logic [      ROW_W-1:0] rd_req_row,
    output logic [       BG_W-1:0] rd_req_bg,
    output logic [       BA_W-1:0] rd_req_ba,
    output logic [      COL_W-1:0] rd_req_col,
    output logic [PIECE_BYTES-1:0] rd_req_need,
    output logic [     PTAG_W-1:0] rd_req_ptag,
    output logic [  AXI_QOS_W-1:0] rd_req_qos,
    input  logic                   rd_gnt,

    // write stream
    output logic                   wr_req_valid,
    output logic [     CHAN_W-1:0] wr_req_chan,
    output logic [      ROW_W-1:0] wr_req_row,
    output logic [       BG_W-1:0] wr_req_bg,
    output logic [       BA_W-1:0] wr_req_ba,
    output logic [      COL_W-1:0] wr_req_col,
    output logic [PIECE_BYTES-1:0] wr_req_mask,
    output logic [  AXI_QOS_W-1:0] wr_req_qos,
    input  logic                   wr_gnt,
    output logic [    PIECE_W-1:0] wr_line_data,
    output logic [PIECE_BYTES-1:0] wr_line_strb,

    // return buffers
    input  logic [         NUM_CHANNELS-1:0] rb_fill_valid,
    input  logic [  NUM_CHANNELS*PORT_W-1:0] rb_fill_port,
    input  logic [  NUM_CHANNELS*PTAG_W-1:0] rb_fill_ptag,
    input  logic [NUM_CHANNELS*RB_IDX_W-1:0] rb_fill_line,
    input  logic [         NUM_CHANNELS-1:0] rb_fill_error,
    input  logic [ NUM_CHANNELS*PIECE_W-1:0] rb_fill_data,
    output logic [         NUM_CHANNELS-1:0] rb_rd_req,
    output logic [NUM_CHANNELS*RB_IDX_W-1:0] rb_rd_line,
    input  logic [         NUM_CHANNELS-1:0] rb_rd_gnt,
    input  logic [         NUM_CHANNELS-1:0] rb_rd_valid,
    input  logic [ NUM_CHANNELS*PIECE_W-1:0] rb_rd_data,
    output logic [         NUM_CHANNELS-1:0] rb_free,
    output logic [NUM_CHANNELS*RB_IDX_W-1:0] rb_free_line,
    output logic                             idle
);

  map_cfg_t map_cfg;
  port_cfg_t port_cfg;
  axi_ax_t aw;
  axi_ax_t ar;
  axi_w_t w;
  axi_b_t b;
  axi_r_t r;
  rd_piece_t rd_req;
  wr_piece_t wr_req;
  wr_line_t wr_line;
  rb_owner_t [NUM_CHANNELS-1:0] fill;
  logic [NUM_CHANNELS-1:0][PIECE_W-1:0] fill_data;
  logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rd_data;
  logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rd_line;
  logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] free_line;

  always_comb begin
    map_cfg = '0;
    map_cfg.chan_pos[0] = chan_pos0;
    map_cfg.chan_pos[1] = chan_pos1;
    map_cfg.bg_pos[0] = bg_pos0;
    map_cfg.bg_pos[1] = bg_pos1;
    map_cfg.ba_pos[0] = ba_pos0;
    map_cfg.ba_pos[1] = ba_pos1;
    map_cfg.col_pos = col_pos;
    map_cfg.row_pos = row_pos;
    map_cfg.xor_en = xor_en;
    map_cfg.xor_pos[0] = xor_pos0;
    map_cfg.xor_pos[1] = xor_pos1;
    map_cfg.xor_pos[2] = xor_pos2;
    map_cfg.xor_pos[3] = xor_pos3;
    map_cfg.mem_size_mb = mem_size_mb;
    map_cfg.ecc_en = ecc_en;
    map_cfg.colhi_pos = colhi_pos;
    port_cfg = '0;
    port_cfg.interleave_dis = interleave_dis;
  end

  assign aw = '{
          id: s_axi_awid,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: axi_burst_e'(s_axi_awburst),
          lock: s_axi_awlock,
          cache: s_axi_awcache,
          prot: s_axi_awprot,
          qos: s_axi_awqos
      };
  assign ar = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: axi_burst_e'(s_axi_arburst),
          lock: s_axi_arlock,
          cache: s_axi_arcache,
          prot: s_axi_arprot,
          qos: s_axi_arqos
      };
  assign w = '{data: s_axi_wdata, strb: s_axi_wstrb, last: s_axi_wlast};

  assign s_axi_bid = b.id;
  assign s_axi_bresp = b.resp;
  assign s_axi_rid = r.id;
  assign s_axi_rdata = r.data;
  assign s_axi_rresp = r.resp;
  assign s_axi_rlast = r.last;

  assign rd_req_chan = rd_req.chan;
  assign rd_req_row = rd_req.addr.row;
  assign rd_req_bg = rd_req.addr.bg;
  assign rd_req_ba = rd_req.addr.ba;
  assign rd_req_col = rd_req.addr.col;
  assign rd_req_need = rd_req.need;
  assign rd_req_ptag = rd_req.ptag;
  assign rd_req_qos = rd_req.qos;
  assign wr_req_chan = wr_req.chan;
  assign wr_req_row = wr_req.addr.row;
  assign wr_req_bg = wr_req.addr.bg;
  assign wr_req_ba = wr_req.addr.ba;
  assign wr_req_col = wr_req.addr.col;
  assign wr_req_mask = wr_req.mask;
  assign wr_req_qos = wr_req.qos;
  assign wr_line_data = wr_line.data;
  assign wr_line_strb = wr_line.strb;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    assign fill[c].port = rb_fill_port[c*PORT_W+:PORT_W];
    assign fill[c].ptag = rb_fill_ptag[c*PTAG_W+:PTAG_W];
    assign fill[c].line = rb_fill_line[c*RB_IDX_W+:RB_IDX_W];
    assign fill_data[c] = rb_fill_data[c*PIECE_W+:PIECE_W];
    assign rd_data[c] = rb_rd_data[c*PIECE_W+:PIECE_W];
    assign rb_rd_line[c*RB_IDX_W+:RB_IDX_W] = rd_line[c];
    assign rb_free_line[c*RB_IDX_W+:RB_IDX_W] = free_line[c];
  end

  ydm_port #(
      .PORT_INDEX  (PORT_INDEX),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_port (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .map_cfg_i      (map_cfg),
      .port_cfg_i     (port_cfg),
      .cfg_state_i    (cfg_state),
      .intake_stop_i  (1'b0),
      .aw_i           (aw),
      .awvalid_i      (s_axi_awvalid),
      .awready_o      (s_axi_awready),
      .w_i            (w),
      .wvalid_i       (s_axi_wvalid),
      .wready_o       (s_axi_wready),
      .b_o            (b),
      .bvalid_o       (s_axi_bvalid),
      .bready_i       (s_axi_bready),
      .ar_i           (ar),
      .arvalid_i      (s_axi_arvalid),
      .arready_o      (s_axi_arready),
      .r_o            (r),
      .rvalid_o       (s_axi_rvalid),
      .rready_i       (s_axi_rready),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_gnt_i       (rd_gnt),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_gnt_i       (wr_gnt),
      .wr_line_o      (wr_line),
      .rb_fill_valid_i(rb_fill_valid),
      .rb_fill_i      (fill),
      .rb_fill_error_i(rb_fill_error),
      .rb_fill_data_i (fill_data),
      .rb_rd_req_o    (rb_rd_req),
      .rb_rd_line_o   (rd_line),
      .rb_rd_gnt_i    (rb_rd_gnt),
      .rb_rd_valid_i  (rb_rd_valid),
      .rb_rd_data_i   (rd_data),
      .rb_free_o      (rb_free),
      .rb_free_line_o (free_line),
      .idle_o         (idle)
  );

endmodule
