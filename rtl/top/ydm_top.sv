`include "ydm_assert.svh"

module ydm_top
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 4,
  parameter int unsigned NUM_PORTS = 6,
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  // axi slave ports
  input  axi_ax_t [NUM_PORTS-1:0]                 s_axi_aw_i,
  input  logic    [NUM_PORTS-1:0]                 s_axi_awvalid_i,
  output logic    [NUM_PORTS-1:0]                 s_axi_awready_o,
  input  axi_w_t  [NUM_PORTS-1:0]                 s_axi_w_i,
  input  logic    [NUM_PORTS-1:0]                 s_axi_wvalid_i,
  output logic    [NUM_PORTS-1:0]                 s_axi_wready_o,
  output axi_b_t  [NUM_PORTS-1:0]                 s_axi_b_o,
  output logic    [NUM_PORTS-1:0]                 s_axi_bvalid_o,
  input  logic    [NUM_PORTS-1:0]                 s_axi_bready_i,
  input  axi_ax_t [NUM_PORTS-1:0]                 s_axi_ar_i,
  input  logic    [NUM_PORTS-1:0]                 s_axi_arvalid_i,
  output logic    [NUM_PORTS-1:0]                 s_axi_arready_o,
  output axi_r_t  [NUM_PORTS-1:0]                 s_axi_r_o,
  output logic    [NUM_PORTS-1:0]                 s_axi_rvalid_o,
  input  logic    [NUM_PORTS-1:0]                 s_axi_rready_i,

  // apb4 register port
  input  logic                                    psel_i,
  input  logic                                    penable_i,
  input  logic                                    pwrite_i,
  input  logic    [APB_ADDR_W-1:0]                paddr_i,
  input  logic    [APB_DATA_W-1:0]                pwdata_i,
  input  logic    [APB_DATA_W/8-1:0]              pstrb_i,
  input  logic    [2:0]                           pprot_i,
  output logic    [APB_DATA_W-1:0]                prdata_o,
  output logic                                    pready_o,
  output logic                                    pslverr_o,
  output logic                                    irq_o,

  // phy interface, per channel
  output phy_cmd_t [NUM_CHANNELS-1:0][1:0]        phy_cmd_o,
  output logic     [NUM_CHANNELS-1:0]             phy_wrdata_valid_o,
  output logic     [NUM_CHANNELS-1:0][PHY_DATA_W-1:0] phy_wrdata_o,
  output logic     [NUM_CHANNELS-1:0][PHY_MASK_W-1:0] phy_wrmask_o,
  input  logic     [NUM_CHANNELS-1:0]             phy_rddata_valid_i,
  input  logic     [NUM_CHANNELS-1:0][PHY_DATA_W-1:0] phy_rddata_i,
  output logic     [NUM_CHANNELS-1:0]             phy_freq_req_o,
  output logic     [NUM_CHANNELS-1:0][POINT_W-1:0] phy_freq_point_o,
  output ratio_e   [NUM_CHANNELS-1:0]             phy_freq_ratio_o,
  input  logic     [NUM_CHANNELS-1:0]             phy_freq_ack_i,
  input  logic     [NUM_CHANNELS-1:0]             phy_upd_req_i,
  output logic     [NUM_CHANNELS-1:0]             phy_upd_ack_o,
  input  logic     [NUM_CHANNELS-1:0]             phy_retrain_req_i,
  output logic     [NUM_CHANNELS-1:0]             phy_retrain_ack_o,
  output logic     [NUM_CHANNELS-1:0]             phy_init_start_o,
  input  logic     [NUM_CHANNELS-1:0]             phy_init_done_i
);

  `YDM_ASSERT_INIT(channels_a, NUM_CHANNELS >= 1 && NUM_CHANNELS <= MAX_CHANNELS)
  `YDM_ASSERT_INIT(ports_a, NUM_PORTS >= 1 && NUM_PORTS <= MAX_PORTS)
  `YDM_ASSERT_INIT(rdq_a, RDQ_DEPTH >= 4 && RDQ_DEPTH <= MAX_RDQ)
  `YDM_ASSERT_INIT(wrq_a, WRQ_DEPTH >= 4 && WRQ_DEPTH <= MAX_WRQ)

  logic rst_n;

  ydm_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // registers and global control
  ydm_cfg_t                                cfg;
  logic           [SEQ_DEPTH-1:0][31:0]    seq_table;
  logic                                    cfg_state;
  logic                                    intake_stop;
  logic                                    init_req;
  logic                                    switch_req;
  logic           [POINT_W-1:0]            switch_point;
  logic                                    drain_req;
  logic                                    snapshot;
  logic                                    counter_clear;
  logic                                    switch_ignored;
  logic                                    switch_busy;
  logic           [POINT_W-1:0]            cur_point;
  chan_counters_t [NUM_CHANNELS-1:0]       counters;
  chan_status_t   [NUM_CHANNELS-1:0]       status;
  logic           [NUM_PORTS-1:0]          port_idle;
  logic           [NUM_CHANNELS-1:0]       ecc_uncorrectable;
  logic           [NUM_CHANNELS-1:0]       ecc_inject_done;
  ecc_counters_t  [NUM_CHANNELS-1:0]       ecc_counters;
  logic           [NUM_CHANNELS-1:0]       ecc_log;
  ecc_log_t       [NUM_CHANNELS-1:0]       ecc_log_entry;

  ydm_regs #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_PORTS   (NUM_PORTS),
    .RDQ_DEPTH   (RDQ_DEPTH),
    .WRQ_DEPTH   (WRQ_DEPTH)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .irq_o           (irq_o),
    .cfg_o           (cfg),
    .seq_table_o     (seq_table),
    .cfg_state_i     (cfg_state),
    .init_req_o      (init_req),
    .switch_req_o    (switch_req),
    .switch_point_o  (switch_point),
    .drain_req_o     (drain_req),
    .snapshot_o      (snapshot),
    .counter_clear_o (counter_clear),
    .switch_busy_i   (switch_busy),
    .switch_ignored_i(switch_ignored),
    .cur_point_i     (cur_point),
    .status_i        (status),
    .counters_i      (counters),
    .ecc_uncorrectable_i(ecc_uncorrectable),
    .ecc_inject_done_i(ecc_inject_done),
    .ecc_counters_i  (ecc_counters),
    .ecc_log_i       (ecc_log),
    .ecc_log_entry_i (ecc_log_entry)
  );

  // channel sequencer control
  logic       [NUM_CHANNELS-1:0] seq_start;
  seq_entry_e                    seq_entry;
  logic       [POINT_W-1:0]      seq_point;
  logic       [NUM_CHANNELS-1:0] seq_busy;
  logic       [NUM_CHANNELS-1:0] seq_join;
  logic                          join_release;
  logic       [NUM_CHANNELS-1:0] chan_empty;

  ydm_opctl #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_PORTS   (NUM_PORTS)
  ) u_opctl (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .init_req_i      (init_req),
    .switch_req_i    (switch_req),
    .switch_point_i  (switch_point),
    .drain_req_i     (drain_req),
    .seq_busy_i      (seq_busy),
    .seq_join_i      (seq_join),
    .chan_empty_i    (chan_empty),
    .port_idle_i     (port_idle),
    .seq_start_o     (seq_start),
    .seq_entry_o     (seq_entry),
    .seq_point_o     (seq_point),
    .join_release_o  (join_release),
    .cfg_state_o     (cfg_state),
    .intake_stop_o   (intake_stop),
    .switch_busy_o   (switch_busy),
    .switch_ignored_o(switch_ignored),
    .cur_point_o     (cur_point)
  );

  // port to channel streams
  logic      [NUM_PORTS-1:0]                    rd_req_valid;
  rd_piece_t [NUM_PORTS-1:0]                    rd_req;
  logic      [NUM_PORTS-1:0]                    rd_gnt;
  logic      [NUM_PORTS-1:0]                    wr_req_valid;
  wr_piece_t [NUM_PORTS-1:0]                    wr_req;
  logic      [NUM_PORTS-1:0]                    wr_gnt;
  wr_line_t  [NUM_PORTS-1:0]                    wr_line;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0]  chan_rd_gnt;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0]  chan_wr_gnt;

  // return buffers to ports
  logic      [NUM_CHANNELS-1:0]                 rb_fill_valid;
  rb_owner_t [NUM_CHANNELS-1:0]                 rb_fill;
  logic      [NUM_CHANNELS-1:0]                 rb_fill_error;
  logic      [NUM_CHANNELS-1:0][PIECE_W-1:0]    rb_fill_data;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0]  rb_rd_valid;
  logic      [NUM_CHANNELS-1:0][PIECE_W-1:0]    rb_rd_data;
  logic      [NUM_CHANNELS-1:0][NUM_PORTS-1:0]  rb_rd_gnt;

  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0]                rb_rd_req;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0][RB_IDX_W-1:0]  rb_rd_line;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0]                rb_free;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0][RB_IDX_W-1:0]  rb_free_line;

  // transposed for the channels
  logic [NUM_CHANNELS-1:0][NUM_PORTS-1:0]                chan_rb_rd_req;
  logic [NUM_CHANNELS-1:0][NUM_PORTS-1:0][RB_IDX_W-1:0]  chan_rb_rd_line;
  logic [NUM_CHANNELS-1:0][NUM_PORTS-1:0]                chan_rb_free;
  logic [NUM_CHANNELS-1:0][NUM_PORTS-1:0][RB_IDX_W-1:0]  chan_rb_free_line;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0]                port_rb_rd_valid;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0]                port_rb_rd_gnt;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_gnt[p] = 1'b0;
      wr_gnt[p] = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        rd_gnt[p] |= chan_rd_gnt[c][p];
        wr_gnt[p] |= chan_wr_gnt[c][p];
        chan_rb_rd_req[c][p] = rb_rd_req[p][c];
        chan_rb_rd_line[c][p] = rb_rd_line[p][c];
        chan_rb_free[c][p] = rb_free[p][c];
        chan_rb_free_line[c][p] = rb_free_line[p][c];
        port_rb_rd_valid[p][c] = rb_rd_valid[c][p];
        port_rb_rd_gnt[p][c] = rb_rd_gnt[c][p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    ydm_port #(
      .PORT_INDEX  (p),
      .NUM_CHANNELS(NUM_CHANNELS)
    ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .map_cfg_i      (cfg.map),
      .port_cfg_i     (cfg.port[p]),
      .cfg_state_i    (cfg_state),
      .intake_stop_i  (intake_stop),
      .aw_i           (s_axi_aw_i[p]),
      .awvalid_i      (s_axi_awvalid_i[p]),
      .awready_o      (s_axi_awready_o[p]),
      .w_i            (s_axi_w_i[p]),
      .wvalid_i       (s_axi_wvalid_i[p]),
      .wready_o       (s_axi_wready_o[p]),
      .b_o            (s_axi_b_o[p]),
      .bvalid_o       (s_axi_bvalid_o[p]),
      .bready_i       (s_axi_bready_i[p]),
      .ar_i           (s_axi_ar_i[p]),
      .arvalid_i      (s_axi_arvalid_i[p]),
      .arready_o      (s_axi_arready_o[p]),
      .r_o            (s_axi_r_o[p]),
      .rvalid_o       (s_axi_rvalid_o[p]),
      .rready_i       (s_axi_rready_i[p]),
      .rd_req_valid_o (rd_req_valid[p]),
      .rd_req_o       (rd_req[p]),
      .rd_gnt_i       (rd_gnt[p]),
      .wr_req_valid_o (wr_req_valid[p]),
      .wr_req_o       (wr_req[p]),
      .wr_gnt_i       (wr_gnt[p]),
      .wr_line_o      (wr_line[p]),
      .rb_fill_valid_i(rb_fill_valid),
      .rb_fill_i      (rb_fill),
      .rb_fill_error_i(rb_fill_error),
      .rb_fill_data_i (rb_fill_data),
      .rb_rd_req_o    (rb_rd_req[p]),
      .rb_rd_line_o   (rb_rd_line[p]),
      .rb_rd_gnt_i    (port_rb_rd_gnt[p]),
      .rb_rd_valid_i  (port_rb_rd_valid[p]),
      .rb_rd_data_i   (rb_rd_data),
      .rb_free_o      (rb_free[p]),
      .rb_free_line_o (rb_free_line[p]),
      .idle_o         (port_idle[p])
    );
  end

  // channel of each accepted AR, so that a channel sees an idle read two cycles before its arbiter
  logic [NUM_PORTS-1:0][CHAN_W-1:0] ar_chan;
  logic [NUM_CHANNELS-1:0]          read_soon;
  logic                             read_any;

  assign read_any = |(s_axi_arvalid_i & s_axi_arready_o);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ar_map
    dram_addr_t ar_dram;
    logic       ar_oor;
    logic       unused_map;

    ydm_addr_map #(
      .NUM_CHANNELS(NUM_CHANNELS)
    ) u_ar_map (
      .map_cfg_i     (cfg.map),
      .addr_i        (s_axi_ar_i[p].addr),
      .chan_o        (ar_chan[p]),
      .addr_o        (ar_dram),
      .out_of_range_o(ar_oor)
    );

    assign unused_map = ^{ar_dram, ar_oor};
  end

  always_comb begin
    read_soon = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (s_axi_arvalid_i[p] && s_axi_arready_o[p] && (32'(ar_chan[p]) == c)) begin
          read_soon[c] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    ydm_channel #(
      .CHANNEL_INDEX(c),
      .NUM_PORTS    (NUM_PORTS),
      .RDQ_DEPTH    (RDQ_DEPTH),
      .WRQ_DEPTH    (WRQ_DEPTH)
    ) u_channel (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .seq_table_i       (seq_table),
      .snapshot_i        (snapshot),
      .counter_clear_i   (counter_clear),
      .seq_start_i       (seq_start[c]),
      .seq_entry_i       (seq_entry),
      .seq_point_i       (seq_point),
      .join_release_i    (join_release),
      .seq_busy_o        (seq_busy[c]),
      .seq_join_o        (seq_join[c]),
      .empty_o           (chan_empty[c]),
      .status_o          (status[c]),
      .counters_o        (counters[c]),
      .ecc_counters_o    (ecc_counters[c]),
      .ecc_log_o         (ecc_log[c]),
      .ecc_log_entry_o   (ecc_log_entry[c]),
      .ecc_uncorrectable_o(ecc_uncorrectable[c]),
      .ecc_inject_done_o (ecc_inject_done[c]),
      .read_any_i        (read_any),
      .read_soon_i       (read_soon[c]),
      .rd_req_valid_i    (rd_req_valid),
      .rd_req_i          (rd_req),
      .rd_gnt_o          (chan_rd_gnt[c]),
      .wr_req_valid_i    (wr_req_valid),
      .wr_req_i          (wr_req),
      .wr_gnt_o          (chan_wr_gnt[c]),
      .wr_line_i         (wr_line),
      .rb_fill_valid_o   (rb_fill_valid[c]),
      .rb_fill_o         (rb_fill[c]),
      .rb_fill_error_o   (rb_fill_error[c]),
      .rb_fill_data_o    (rb_fill_data[c]),
      .rb_rd_req_i       (chan_rb_rd_req[c]),
      .rb_rd_line_i      (chan_rb_rd_line[c]),
      .rb_rd_gnt_o       (rb_rd_gnt[c]),
      .rb_rd_valid_o     (rb_rd_valid[c]),
      .rb_rd_data_o      (rb_rd_data[c]),
      .rb_free_i         (chan_rb_free[c]),
      .rb_free_line_i    (chan_rb_free_line[c]),
      .phy_cmd_o         (phy_cmd_o[c]),
      .phy_wrdata_valid_o(phy_wrdata_valid_o[c]),
      .phy_wrdata_o      (phy_wrdata_o[c]),
      .phy_wrmask_o      (phy_wrmask_o[c]),
      .phy_rddata_valid_i(phy_rddata_valid_i[c]),
      .phy_rddata_i      (phy_rddata_i[c]),
      .phy_freq_req_o    (phy_freq_req_o[c]),
      .phy_freq_point_o  (phy_freq_point_o[c]),
      .phy_freq_ratio_o  (phy_freq_ratio_o[c]),
      .phy_freq_ack_i    (phy_freq_ack_i[c]),
      .phy_upd_req_i     (phy_upd_req_i[c]),
      .phy_upd_ack_o     (phy_upd_ack_o[c]),
      .phy_retrain_req_i (phy_retrain_req_i[c]),
      .phy_retrain_ack_o (phy_retrain_ack_o[c]),
      .phy_init_start_o  (phy_init_start_o[c]),
      .phy_init_done_i   (phy_init_done_i[c])
    );
  end

  // at most one channel grants a port's stream in a cycle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gnt_check
    logic [NUM_CHANNELS-1:0] rd_col;
    logic [NUM_CHANNELS-1:0] wr_col;
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_col
      assign rd_col[c] = chan_rd_gnt[c][p];
      assign wr_col[c] = chan_wr_gnt[c][p];
    end
    `YDM_ASSERT_CLK(a_rd_gnt_onehot, $onehot0(rd_col), clk_i, rst_n)
    `YDM_ASSERT_CLK(a_wr_gnt_onehot, $onehot0(wr_col), clk_i, rst_n)
  end

endmodule
