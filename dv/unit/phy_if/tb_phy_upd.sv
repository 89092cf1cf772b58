module tb_phy_upd
  import ydm_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [NUM_POINTS*$bits(timing_set_t)-1:0] tset_prog_i,
    input  logic [                  SEQ_DEPTH*32-1:0] seq_table_i,
    input  logic [     NUM_SEQ_ENTRIES*SEQ_IDX_W-1:0] seq_entry_pc_i,
    input  logic                                      init_start_i,
    input  logic                                      pd_enable_i,
    input  logic [                              15:0] pd_idle_i,
    input  logic [                              11:0] upd_window_i,
    input  logic                                      refresh_limit_i,
    // the testbench plays the refresh engine on the maintenance port
    input  logic                                      maint_req_i,
    input  logic [                               3:0] maint_cmd_i,
    input  logic [                        BANK_W-1:0] maint_bank_i,
    input  logic [                         ROW_W-1:0] maint_row_i,
    output logic                                      maint_gnt_o,
    // a fault of the bench that keeps the timing engine busy for the update arbiter
    input  logic                                      stall_i,
    input  logic                                      phy_init_done_i,
    output logic                                      phy_init_start_o,
    input  logic                                      phy_upd_req_i,
    output logic                                      phy_upd_ack_o,
    input  logic                                      phy_retrain_req_i,
    output logic                                      phy_retrain_ack_o,
    output logic [                               1:0] slot_valid_o,
    output logic [                               7:0] slot_cmd_o,
    output logic [                      2*BANK_W-1:0] slot_bank_o,
    output logic [                               1:0] power_o,
    output logic                                      seq_busy_o,
    output logic                                      init_done_o,
    output logic                                      upd_hold_o,
    output logic [                     NUM_BANKS-1:0] bank_open_o,
    output logic                                      timing_idle_o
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
  logic [NUM_BANKS-1:0] act_rdy, rd_rdy, wr_rdy, pre_rdy, refpb_rdy, bank_open;
  logic prea_rdy, refab_rdy, mr_rdy, power_rdy, data_idle, timing_idle, rd_expect;
  logic seq_busy, seq_bus_own, seq_cmd_req, seq_cmd_gnt, sched_hold, tset_load;
  logic [POINT_W-1:0] tset_point;
  phy_cmd_t seq_cmd, maint_cmd;
  power_e power;
  power_cfg_t power_cfg;
  phy_cfg_t phy_cfg;
  chan_status_t seq_status;
  logic upd_hold, upd_pending, upd_prea;
  ecc_event_t ecc_event;

  assign tset_prog = tset_prog_i;

  always_comb begin
    power_cfg = '0;
    power_cfg.pd_enable = pd_enable_i;
    power_cfg.pd_idle = pd_idle_i;
    phy_cfg = '0;
    phy_cfg.upd_window = upd_window_i;
    maint_cmd = '0;
    maint_cmd.valid = 1'b1;
    maint_cmd.cmd = cmd_e'(maint_cmd_i);
    {maint_cmd.bg, maint_cmd.ba} = maint_bank_i;
    maint_cmd.row = maint_row_i;
  end

  ydm_timing u_timing (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .tset_prog_i (tset_prog),
      .tset_load_i (tset_load),
      .tset_point_i(tset_point),
      .tset_o      (tset),
      .slot_i      (slot),
      .power_i     (power),
      .seq_busy_i  (seq_bus_own),
      .upd_hold_i  (upd_hold),
      .init_i      (phy_init_start_o),
      .rd_expect_i (rd_expect),
      .act_rdy_o   (act_rdy),
      .rd_rdy_o    (rd_rdy),
      .wr_rdy_o    (wr_rdy),
      .pre_rdy_o   (pre_rdy),
      .refpb_rdy_o (refpb_rdy),
      .prea_rdy_o  (prea_rdy),
      .refab_rdy_o (refab_rdy),
      .mr_rdy_o    (mr_rdy),
      .power_rdy_o (power_rdy),
      .bank_open_o (bank_open),
      .bank_row_o  (),
      .data_idle_o (data_idle),
      .idle_o      (timing_idle)
  );

  ydm_seq u_seq (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .seq_table_i     (seq_table_i),
      .seq_entry_pc_i  (seq_entry_pc_i),
      .power_cfg_i     (power_cfg),
      .refresh_cfg_i   ('0),
      .tset_i          (tset),
      .start_i         (init_start_i),
      .entry_i         (SEQ_INIT),
      .point_i         ('0),
      .join_release_i  (1'b0),
      .busy_o          (seq_busy),
      .bus_own_o       (seq_bus_own),
      .init_own_o      (),
      .join_o          (),
      .refresh_open_o  (),
      .chan_idle_i     (1'b1),
      .req_pending_i   (1'b0),
      .refresh_debt_i  ('0),
      .maint_req_i     (maint_req_i),
      .maint_due_i     (1'b0),
      .refresh_limit_i (refresh_limit_i),
      .upd_pending_i   (upd_pending),
      .upd_hold_i      (upd_hold),
      .timing_idle_i   (timing_idle),
      .data_idle_i     (data_idle),
      .pd_wait_o       (),
      .cmd_req_o       (seq_cmd_req),
      .cmd_o           (seq_cmd),
      .cmd_gnt_i       (seq_cmd_gnt),
      .intake_block_o  (),
      .sched_hold_o    (sched_hold),
      .sched_drain_o   (),
      .tset_load_o     (tset_load),
      .tset_point_o    (tset_point),
      .power_o         (power),
      .phy_freq_req_o  (),
      .phy_freq_point_o(),
      .phy_freq_ratio_o(),
      .phy_freq_ack_i  (1'b0),
      .phy_init_start_o(phy_init_start_o),
      .phy_init_done_i (phy_init_done_i),
      .status_o        (seq_status)
  );

  // the queues stay empty, so the issue stage sees only the sequencer and the maintenance port
  ydm_sched_issue #(
      .WRQ_DEPTH(24)
  ) u_issue (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .fast_act_en_i   (1'b0),
      .act_rdy_i       (act_rdy),
      .rd_rdy_i        (rd_rdy),
      .wr_rdy_i        (wr_rdy),
      .pre_rdy_i       (pre_rdy),
      .refpb_rdy_i     (refpb_rdy),
      .prea_rdy_i      (prea_rdy),
      .refab_rdy_i     (refab_rdy),
      .mr_rdy_i        (mr_rdy),
      .power_rdy_i     (power_rdy),
      .bank_open_i     (bank_open),
      .bank_block_i    ('0),
      .maint_req_i     (maint_req_i),
      .maint_cmd_i     (maint_cmd),
      .maint_urgent_i  (1'b0),
      .maint_gnt_o     (maint_gnt_o),
      .seq_cmd_req_i   (seq_cmd_req),
      .seq_cmd_i       (seq_cmd),
      .seq_cmd_gnt_o   (seq_cmd_gnt),
      .hold_i          (sched_hold),
      .upd_hold_i      (upd_hold),
      .upd_prea_i      (upd_prea),
      .fast_valid_i    (1'b0),
      .fast_addr_i     ('0),
      .fast_block_i    ('0),
      .queue_act_i     (1'b0),
      .cas_bank_i      ('0),
      .act_bank_i      ('0),
      .cas_bank_block_o(),
      .act_bank_block_o(),
      .cas_allowed_o   (),
      .act_allowed_o   (),
      .write_mode_i    (1'b0),
      .act_write_i     (1'b0),
      .rd_cas_valid_i  (1'b0),
      .rd_cas_addr_i   ('0),
      .rd_cas_owner_i  ('0),
      .rd_cas_ecc_i    ('0),
      .wr_cas_valid_i  (1'b0),
      .wr_cas_addr_i   ('0),
      .wr_cas_idx_i    ('0),
      .wr_cas_ecc_i    ('0),
      .rd_act_valid_i  (1'b0),
      .rd_act_urgent_i (1'b0),
      .rd_act_addr_i   ('0),
      .wr_act_valid_i  (1'b0),
      .wr_act_urgent_i (1'b0),
      .wr_act_addr_i   ('0),
      .pre_urgent_i    ('0),
      .pre_conflict_i  ('0),
      .pre_close_i     ('0),
      .cas_valid_o     (),
      .slot_o          (slot),
      .ecc_slot_o      (),
      .act_bank_o      (),
      .act_for_write_o (),
      .pre_bank_o      (),
      .pre_urgent_o    (),
      .cas_bank_o      (),
      .conflict_pre_o  ()
  );

  ydm_phy_if u_phy_if (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .phy_cfg_i         (phy_cfg),
      .tset_i            (tset),
      .slot_i            (slot),
      .ecc_en_i          (1'b0),
      .ecc_slot_i        ('0),
      .ecc_wr_i          ('0),
      .ecc_wr_ready_o    (),
      .phy_cmd_o         (),
      .wd_start_o        (),
      .phy_rddata_valid_i(1'b0),
      .phy_rddata_i      ('0),
      .rd_fill_valid_o   (),
      .rd_fill_owner_o   (),
      .rd_fill_merge_o   (),
      .rd_fill_select_o  (),
      .rd_fill_data_o    (),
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
      .ecc_event_o       (ecc_event),
      .mrr_valid_o       (),
      .mrr_data_o        (),
      .seq_busy_i        (seq_busy),
      .power_i           (power),
      .bank_open_i       (bank_open),
      .timing_idle_i     (timing_idle && !stall_i),
      .refresh_limit_i   (refresh_limit_i),
      .phy_upd_req_i     (phy_upd_req_i),
      .phy_upd_ack_o     (phy_upd_ack_o),
      .phy_retrain_req_i (phy_retrain_req_i),
      .phy_retrain_ack_o (phy_retrain_ack_o),
      .upd_hold_o        (upd_hold),
      .upd_pending_o     (upd_pending),
      .upd_prea_o        (upd_prea),
      .rd_expect_o       (rd_expect),
      .idle_o            ()
  );

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_valid_o[s] = slot[s].cmd.valid;
    assign slot_cmd_o[4*s+:4] = slot[s].cmd.cmd;
    assign slot_bank_o[BANK_W*s+:BANK_W] = {slot[s].cmd.bg, slot[s].cmd.ba};
  end

  assign power_o = power;
  assign seq_busy_o = seq_busy;
  assign init_done_o = seq_status.init_done;
  assign upd_hold_o = upd_hold;
  assign bank_open_o = bank_open;
  assign timing_idle_o = timing_idle;

  logic unused_event;
  assign unused_event = ^ecc_event;

endmodule
