module ydm_datapath_harness
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 3,
    parameter int unsigned WRQ_DEPTH = 24,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH),
    localparam int unsigned OWNER_W = $bits(rb_owner_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // settings
    input ratio_e ratio_i,
    input logic [5:0] rl_i,
    input logic [5:0] wl_i,
    input logic [11:0] upd_window_i,
    input logic [NUM_PORTS-1:0][6:0] rb_quota_i,

    // command slots
    input logic [1:0] slot_valid_i,
    input logic [1:0][3:0] slot_cmd_i,
    input logic [1:0][OWNER_W-1:0] slot_owner_i,
    input logic [1:0][WRQ_IDX_W-1:0] slot_wslot_i,
    output logic [1:0] phy_cmd_valid_o,
    output logic [1:0][3:0] phy_cmd_o,

    // phy data
    input logic phy_rddata_valid_i,
    input logic [PHY_DATA_W-1:0] phy_rddata_i,
    output logic phy_wrdata_valid_o,
    output logic [PHY_DATA_W-1:0] phy_wrdata_o,
    output logic [PHY_MASK_W-1:0] phy_wrmask_o,

    // write insertion
    input logic [NUM_PORTS-1:0][PIECE_W-1:0] wr_data_i,
    input logic [NUM_PORTS-1:0][PIECE_BYTES-1:0] wr_strb_i,
    input logic ins_s1_valid_i,
    input logic [PORT_W-1:0] ins_s1_port_i,
    input logic wb_we_i,
    input logic [WRQ_W-1:0] wb_slot_i,

    // forwards
    input logic fwd_req_valid_i,
    input logic [WRQ_W-1:0] fwd_req_slot_i,
    input logic [OWNER_W-1:0] fwd_req_owner_i,
    output logic fwd_req_ready_o,
    output logic fwd_done_o,
    output logic [WRQ_W-1:0] fwd_done_slot_o,

    // return buffer
    input logic rb_alloc_i,
    input logic [PORT_W-1:0] rb_alloc_port_i,
    output logic rb_line_ok_o,
    output logic [RB_IDX_W-1:0] rb_free_line_o,
    output logic [NUM_PORTS-1:0] rb_quota_ok_o,
    output logic fill_valid_o,
    output logic [OWNER_W-1:0] fill_owner_o,
    output logic [PIECE_W-1:0] fill_data_o,
    input logic [NUM_PORTS-1:0] rd_req_i,
    input logic [NUM_PORTS-1:0][RB_IDX_W-1:0] rd_line_i,
    output logic [NUM_PORTS-1:0] rd_gnt_o,
    output logic [NUM_PORTS-1:0] rd_valid_o,
    output logic [PIECE_W-1:0] rd_data_o,
    input logic [NUM_PORTS-1:0] free_i,
    input logic [NUM_PORTS-1:0][RB_IDX_W-1:0] free_line_i,

    // mode register reads
    output logic mrr_valid_o,
    output logic [MR_DATA_W-1:0] mrr_data_o,

    // update arbiter
    input logic seq_busy_i,
    input logic [1:0] power_i,
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic timing_idle_i,
    input logic refresh_limit_i,
    input logic phy_upd_req_i,
    output logic phy_upd_ack_o,
    input logic phy_retrain_req_i,
    output logic phy_retrain_ack_o,
    output logic upd_hold_o,
    output logic upd_prea_o,
    output logic upd_pending_o,
    output logic idle_o
);

  // The reset seen by the units stays low until the test has driven it low
  // once, so no check runs on the random state before the first reset.
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = rst_ni && reset_seen;

  timing_set_t tset;
  phy_cfg_t phy_cfg;
  port_cfg_t [MAX_PORTS-1:0] port_cfg;
  slot_cmd_t [1:0] slot;
  phy_cmd_t [1:0] phy_cmd;
  wr_line_t [NUM_PORTS-1:0] wr_line;
  rb_owner_t fill_owner;

  logic wd_start;
  logic rd_fill_valid;
  rb_owner_t rd_fill_owner;
  logic rd_fill_merge;
  logic [RB_FILL_COPIES-1:0] rd_fill_select;
  logic [PIECE_W-1:0] rd_fill_data;
  logic fwd_fill_valid;
  rb_owner_t fwd_fill_owner;
  logic [PIECE_W-1:0] fwd_fill_data;
  logic fwd_fill_ready;

  always_comb begin
    tset               = '0;
    tset.ratio         = ratio_i;
    tset.rl            = rl_i;
    tset.wl            = wl_i;
    phy_cfg            = '0;
    phy_cfg.upd_window = upd_window_i;
    port_cfg           = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p].rb_quota = rb_quota_i[p];
    end
    slot = '0;
    for (int k = 0; k < 2; k++) begin
      slot[k].cmd.valid = slot_valid_i[k];
      slot[k].cmd.cmd   = cmd_e'(slot_cmd_i[k]);
      slot[k].owner     = slot_owner_i[k];
      slot[k].slot      = slot_wslot_i[k];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_line[p].data = wr_data_i[p];
      wr_line[p].strb = wr_strb_i[p];
    end
    for (int k = 0; k < 2; k++) begin
      phy_cmd_valid_o[k] = phy_cmd[k].valid;
      phy_cmd_o[k]       = phy_cmd[k].cmd;
    end
  end

  assign fill_owner_o = fill_owner;

  ydm_phy_if u_phy_if (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .phy_cfg_i         (phy_cfg),
      .tset_i            (tset),
      .slot_i            (slot),
      .ecc_en_i          (1'b0),
      .ecc_slot_i        ('0),
      .ecc_wr_i          ('0),
      .ecc_wr_ready_o    (),
      .phy_cmd_o         (phy_cmd),
      .wd_start_o        (wd_start),
      .phy_rddata_valid_i(phy_rddata_valid_i),
      .phy_rddata_i      (phy_rddata_i),
      .rd_fill_valid_o   (rd_fill_valid),
      .rd_fill_owner_o   (rd_fill_owner),
      .rd_fill_merge_o   (rd_fill_merge),
      .rd_fill_select_o  (rd_fill_select),
      .rd_fill_data_o    (rd_fill_data),
      .rd_fill_error_o   (),
      .rd_fill_poison_o  (),
      .ecc_retire_o      (),
      .ecc_fill_o        (),
      .ecc_fill_data_o   (),
      .ecc_update_o      (),
      .ecc_update_group_o(),
      .ecc_update_wr_o   (),
      .ecc_read_o        (),
      .ecc_line_o        (),
      .ecc_read_word_o   (),
      .ecc_check_i       ('0),
      .ecc_event_o       (),
      .mrr_valid_o       (mrr_valid_o),
      .mrr_data_o        (mrr_data_o),
      .seq_busy_i        (seq_busy_i),
      .power_i           (power_e'(power_i)),
      .bank_open_i       (bank_open_i),
      .timing_idle_i     (timing_idle_i),
      .refresh_limit_i   (refresh_limit_i),
      .phy_upd_req_i     (phy_upd_req_i),
      .phy_upd_ack_o     (phy_upd_ack_o),
      .phy_retrain_req_i (phy_retrain_req_i),
      .phy_retrain_ack_o (phy_retrain_ack_o),
      .upd_hold_o        (upd_hold_o),
      .upd_prea_o        (upd_prea_o),
      .upd_pending_o     (upd_pending_o),
      .rd_expect_o       (),
      .idle_o            (idle_o)
  );

  ydm_wrdata #(
      .NUM_PORTS(NUM_PORTS),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_wrdata (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tset_i            (tset),
      .wr_line_i         (wr_line),
      .ins_s1_valid_i    (ins_s1_valid_i),
      .ins_s1_port_i     (ins_s1_port_i),
      .ins_s1_zero_i     (1'b0),
      .wb_we_i           (wb_we_i),
      .wb_slot_i         (wb_slot_i),
      .slot_i            (slot),
      .ecc_en_i          (1'b0),
      .ecc_slot_i        ('0),
      .ecc_wr_i          ('0),
      .stage_line_o      (),
      .wd_start_i        (wd_start),
      .phy_wrdata_valid_o(phy_wrdata_valid_o),
      .phy_wrdata_o      (phy_wrdata_o),
      .phy_wrmask_o      (phy_wrmask_o),
      .fwd_req_valid_i   (fwd_req_valid_i),
      .fwd_req_slot_i    (fwd_req_slot_i),
      .fwd_req_owner_i   (fwd_req_owner_i),
      .fwd_req_need_i    ('0),
      .fwd_req_ready_o   (fwd_req_ready_o),
      .fwd_done_o        (fwd_done_o),
      .fwd_done_slot_o   (fwd_done_slot_o),
      .fwd_fill_valid_o  (fwd_fill_valid),
      .fwd_fill_owner_o  (fwd_fill_owner),
      .fwd_fill_data_o   (fwd_fill_data),
      .fwd_fill_poison_o (),
      .fwd_fill_ready_i  (fwd_fill_ready),
      .poison_i          ('0),
      .merge_rd_req_i    (1'b0),
      .merge_rd_slot_i   ('0),
      .merge_rd_gnt_o    (),
      .merge_rd_data_o   (),
      .merge_wr_req_i    (1'b0),
      .merge_wr_slot_i   ('0),
      .merge_wr_line_i   ('0),
      .merge_wr_gnt_o    ()
  );

  ydm_rdret #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rdret (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .port_cfg_i      (port_cfg),
      .ecc_en_i        (1'b0),
      .fill_lines_i    ('0),
      .rb_alloc_i      (rb_alloc_i),
      .rb_alloc_port_i (rb_alloc_port_i),
      .rb_line_ok_o    (rb_line_ok_o),
      .rb_free_line_o  (rb_free_line_o),
      .rb_quota_ok_o   (rb_quota_ok_o),
      .reserve_alloc_i (1'b0),
      .reserve_ok_o    (),
      .reserve_line_o  (),
      .rd_fill_valid_i (rd_fill_valid),
      .rd_fill_owner_i (rd_fill_owner),
      .rd_fill_merge_i (rd_fill_merge),
      .rd_fill_select_i(rd_fill_select),
      .rd_fill_data_i  (rd_fill_data),
      .rd_fill_error_i (1'b0),
      .rd_fill_poison_i('0),
      .fwd_fill_valid_i(fwd_fill_valid),
      .fwd_fill_owner_i(fwd_fill_owner),
      .fwd_fill_data_i (fwd_fill_data),
      .fwd_fill_poison_i('0),
      .fwd_fill_ready_o(fwd_fill_ready),
      .fill_valid_o    (fill_valid_o),
      .fill_o          (fill_owner),
      .fill_data_o     (fill_data_o),
      .fill_error_o    (),
      .merge_fill_valid_o (),
      .merge_fill_o       (),
      .merge_fill_poison_o(),
      .merge_rd_req_i  (1'b0),
      .merge_rd_line_i ('0),
      .merge_rd_gnt_o  (),
      .rd_req_i        (rd_req_i),
      .rd_line_i       (rd_line_i),
      .rd_gnt_o        (rd_gnt_o),
      .rd_valid_o      (rd_valid_o),
      .rd_data_o       (rd_data_o),
      .free_i          (free_i),
      .free_line_i     (free_line_i)
  );

endmodule
