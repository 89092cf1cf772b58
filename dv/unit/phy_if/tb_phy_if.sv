module tb_phy_if
  import ydm_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [  NUM_POINTS*$bits(timing_set_t)-1:0] tset_prog_i,
    input  logic                                       tset_load_i,
    input  logic [                        POINT_W-1:0] tset_point_i,
    // slot 0, slot 1 stays empty
    input  logic                                       cmd_valid_i,
    input  logic [                                3:0] cmd_i,
    input  logic [                           BG_W-1:0] cmd_bg_i,
    input  logic [                           BA_W-1:0] cmd_ba_i,
    input  logic [                          ROW_W-1:0] cmd_row_i,
    input  logic [                          COL_W-1:0] cmd_col_i,
    input  logic [                $bits(rb_owner_t)-1:0] cmd_owner_i,
    input  logic                                       phy_rddata_valid_i,
    input  logic [                     PHY_DATA_W-1:0] phy_rddata_i,
    output logic                                       rd_fill_valid_o,
    output logic [                $bits(rb_owner_t)-1:0] rd_fill_owner_o,
    output logic [                        PIECE_W-1:0] rd_fill_data_o,
    output logic                                       rd_fill_error_o,
    output logic                                       mrr_valid_o,
    output logic [                      MR_DATA_W-1:0] mrr_data_o,
    output logic                                       wd_start_o,
    output logic [                      NUM_BANKS-1:0] act_rdy_o,
    output logic [                      NUM_BANKS-1:0] rd_rdy_o,
    output logic [                      NUM_BANKS-1:0] wr_rdy_o,
    output logic                                       mr_rdy_o,
    output logic                                       power_rdy_o,
    output logic                                       data_idle_o,
    output logic                                       timing_idle_o,
    output logic                                       rd_expect_o,
    output logic                                       phy_idle_o,
    output logic [                                5:0] active_rl_o,
    output logic [                                5:0] active_wl_o,
    output logic [                                1:0] active_ratio_o,
    output logic [                                7:0] active_t_rcd_o
);

  // the design sees no clock edge before the testbench drives its reset
  logic clk_enable;
  logic clk;

  initial clk_enable = 1'b0;
  always @(negedge clk_i) clk_enable <= 1'b1;
  assign clk = clk_i && clk_enable;

  timing_set_t [NUM_POINTS-1:0] tset_prog;
  timing_set_t tset;
  slot_cmd_t [1:0] slot;
  rb_owner_t fill_owner;
  logic [NUM_BANKS-1:0] bank_open;
  logic timing_idle;
  logic rd_expect;
  ecc_event_t ecc_event;

  assign tset_prog = tset_prog_i;

  always_comb begin
    slot = '0;
    slot[0].cmd.valid = cmd_valid_i;
    slot[0].cmd.cmd = cmd_e'(cmd_i);
    slot[0].cmd.bg = cmd_bg_i;
    slot[0].cmd.ba = cmd_ba_i;
    slot[0].cmd.row = cmd_row_i;
    slot[0].cmd.col = cmd_col_i;
    slot[0].owner = rb_owner_t'(cmd_owner_i);
  end

  ydm_timing u_timing (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .tset_prog_i (tset_prog),
      .tset_load_i (tset_load_i),
      .tset_point_i(tset_point_i),
      .tset_o      (tset),
      .slot_i      (slot),
      .power_i     (PWR_ACTIVE),
      .seq_busy_i  (1'b0),
      .upd_hold_i  (1'b0),
      .init_i      (1'b0),
      .rd_expect_i (rd_expect),
      .act_rdy_o   (act_rdy_o),
      .rd_rdy_o    (rd_rdy_o),
      .wr_rdy_o    (wr_rdy_o),
      .pre_rdy_o   (),
      .refpb_rdy_o (),
      .prea_rdy_o  (),
      .refab_rdy_o (),
      .mr_rdy_o    (mr_rdy_o),
      .power_rdy_o (power_rdy_o),
      .bank_open_o (bank_open),
      .bank_row_o  (),
      .data_idle_o (data_idle_o),
      .idle_o      (timing_idle)
  );

  ydm_phy_if u_phy_if (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .phy_cfg_i         ('0),
      .tset_i            (tset),
      .slot_i            (slot),
      .ecc_en_i          (1'b0),
      .ecc_slot_i        ('0),
      .ecc_wr_i          ('0),
      .ecc_wr_ready_o    (),
      .phy_cmd_o         (),
      .wd_start_o        (wd_start_o),
      .phy_rddata_valid_i(phy_rddata_valid_i),
      .phy_rddata_i      (phy_rddata_i),
      .rd_fill_valid_o   (rd_fill_valid_o),
      .rd_fill_owner_o   (fill_owner),
      .rd_fill_merge_o   (),
      .rd_fill_select_o  (),
      .rd_fill_data_o    (rd_fill_data_o),
      .rd_fill_error_o   (rd_fill_error_o),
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
      .ecc_event_o       (ecc_event),
      .mrr_valid_o       (mrr_valid_o),
      .mrr_data_o        (mrr_data_o),
      .seq_busy_i        (1'b0),
      .power_i           (PWR_ACTIVE),
      .bank_open_i       (bank_open),
      .timing_idle_i     (timing_idle),
      .refresh_limit_i   (1'b0),
      .phy_upd_req_i     (1'b0),
      .phy_upd_ack_o     (),
      .phy_retrain_req_i (1'b0),
      .phy_retrain_ack_o (),
      .upd_hold_o        (),
      .upd_pending_o     (),
      .upd_prea_o        (),
      .rd_expect_o       (rd_expect),
      .idle_o            (phy_idle_o)
  );

  assign rd_fill_owner_o = fill_owner;
  assign timing_idle_o = timing_idle;
  assign rd_expect_o = rd_expect;
  assign active_rl_o = tset.rl;
  assign active_wl_o = tset.wl;
  assign active_ratio_o = tset.ratio;
  assign active_t_rcd_o = tset.t_rcd;

  logic unused_event;
  assign unused_event = ^ecc_event;

endmodule
