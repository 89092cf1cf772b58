module ydm_sched_tb
  import ydm_pkg::*;
#(
    parameter  int unsigned RDQ_DEPTH = 64,
    parameter  int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W     = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W     = $clog2(WRQ_DEPTH)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  sched_cfg_t                                   sched_cfg_i,
    input  timing_set_t [NUM_POINTS-1:0]                 tset_prog_i,
    input  logic                                         tset_load_i,
    input  logic        [   POINT_W-1:0]                 tset_point_i,
    input  power_e                                       power_i,
    input  logic                                         seq_busy_i,
    input  logic                                         upd_hold_i,
    input  logic                                         pre_hold_i,
    input  logic                                         init_i,
    input  logic        [ RDQ_DEPTH-1:0]                 rd_valid_i,
    input  logic        [ RDQ_DEPTH-1:0]                 rd_ready_i,
    input  logic        [ RDQ_DEPTH-1:0]                 rd_hit_i,
    input  logic        [ RDQ_DEPTH-1:0]                 rd_urgent_i,
    input  dram_addr_t  [ RDQ_DEPTH-1:0]                 rd_addr_i,
    input  rb_owner_t   [ RDQ_DEPTH-1:0]                 rd_owner_i,
    input  logic        [ RDQ_DEPTH-1:0][     SEQ_W-1:0] rd_seq_i,
    input  logic        [ RDQ_DEPTH-1:0][ RDQ_DEPTH-1:0] rd_older_i,
    input  logic                                         ecc_en_i,
    input  logic        [ RDQ_DEPTH-1:0]                 rd_checked_i,
    input  logic        [ RDQ_DEPTH-1:0][ECC_LINE_W-1:0] rd_ecc_line_i,
    input  logic        [ RDQ_DEPTH-1:0]                 rd_own_check_i,
    input  logic        [ RDQ_DEPTH-1:0][ ECC_WORDS-1:0] rd_need_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_valid_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_ready_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_hit_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_urgent_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_held_on_i,
    input  dram_addr_t  [ WRQ_DEPTH-1:0]                 wr_addr_i,
    input  logic        [ WRQ_DEPTH-1:0][     SEQ_W-1:0] wr_seq_i,
    input  logic        [ WRQ_DEPTH-1:0][ WRQ_DEPTH-1:0] wr_older_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_cas_block_i,
    input  logic        [ WRQ_DEPTH-1:0]                 wr_check_i,
    input  logic        [       RDQ_W:0]                 rd_count_i,
    input  logic        [       WRQ_W:0]                 wr_count_i,
    input  logic                                         fast_valid_i,
    input  dram_addr_t                                   fast_addr_i,
    input  logic        [ NUM_BANKS-1:0]                 bank_block_i,
    input  logic                                         maint_req_i,
    input  phy_cmd_t                                     maint_cmd_i,
    input  logic                                         maint_urgent_i,
    output logic                                         maint_gnt_o,
    input  logic                                         seq_cmd_req_i,
    input  phy_cmd_t                                     seq_cmd_i,
    output logic                                         seq_cmd_gnt_o,
    input  logic                                         hold_i,
    input  logic                                         drain_i,
    output logic                                         rd_pick_valid_o,
    output logic        [     RDQ_W-1:0]                 rd_pick_idx_o,
    output logic                                         rd_pick_check_o,
    output logic                                         wr_pick_valid_o,
    output logic        [     WRQ_W-1:0]                 wr_pick_idx_o,
    output slot_cmd_t   [           1:0]                 slot_o,
    output ecc_slot_t   [           1:0]                 ecc_slot_o,
    output logic        [ NUM_BANKS-1:0]                 hit_pending_o,
    output logic        [ NUM_BANKS-1:0]                 bank_open_o,
    output logic        [ NUM_BANKS-1:0][     ROW_W-1:0] bank_row_o,
    output logic                                         idle_o,
    output ratio_e                                       ratio_o,
    output logic        [ NUM_BANKS-1:0]                 act_rdy_o
);

  // Inputs start random in Verilator, so a clock edge at time zero could meet a
  // released reset and state that was never reset. Hold reset until it has been seen.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign rst_n = rst_ni && reset_seen;

  timing_set_t tset;
  logic [NUM_BANKS-1:0] act_rdy, rd_rdy, wr_rdy, pre_rdy, refpb_rdy;
  logic prea_rdy, refab_rdy, mr_rdy, power_rdy;

  assign ratio_o   = tset.ratio;
  assign act_rdy_o = act_rdy;

  ydm_sched #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .sched_cfg_i    (sched_cfg_i),
      .tset_i         (tset),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_i     (rd_ready_i),
      .rd_hit_i       (rd_hit_i),
      .rd_urgent_i    (rd_urgent_i),
      .rd_addr_i      (rd_addr_i),
      .rd_owner_i     (rd_owner_i),
      .rd_seq_i       (rd_seq_i),
      .rd_older_i     (rd_older_i),
      .ecc_en_i       (ecc_en_i),
      .rd_checked_i   (rd_checked_i),
      .rd_ecc_line_i  (rd_ecc_line_i),
      .rd_own_check_i (rd_own_check_i),
      .rd_need_i      (rd_need_i),
      .rd_fill_i      ('0),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_i     (wr_ready_i),
      .wr_hit_i       (wr_hit_i),
      .wr_urgent_i    (wr_urgent_i),
      .wr_held_on_i   (wr_held_on_i),
      .wr_addr_i      (wr_addr_i),
      .wr_seq_i       (wr_seq_i),
      .wr_older_i     (wr_older_i),
      .wr_cas_block_i (wr_cas_block_i),
      .wr_check_i     (wr_check_i),
      .rd_count_i     (rd_count_i),
      .wr_count_i     (wr_count_i),
      .fast_valid_i   (fast_valid_i),
      .fast_addr_i    (fast_addr_i),
      .act_rdy_i      (act_rdy),
      .rd_rdy_i       (rd_rdy),
      .wr_rdy_i       (wr_rdy),
      .pre_rdy_i      (pre_rdy),
      .refpb_rdy_i    (refpb_rdy),
      .prea_rdy_i     (prea_rdy),
      .refab_rdy_i    (refab_rdy),
      .mr_rdy_i       (mr_rdy),
      .power_rdy_i    (power_rdy),
      .bank_open_i    (bank_open_o),
      .bank_block_i   (bank_block_i),
      .maint_req_i    (maint_req_i),
      .maint_cmd_i    (maint_cmd_i),
      .maint_urgent_i (maint_urgent_i),
      .maint_gnt_o    (maint_gnt_o),
      .seq_cmd_req_i  (seq_cmd_req_i),
      .seq_cmd_i      (seq_cmd_i),
      .seq_cmd_gnt_o  (seq_cmd_gnt_o),
      .hold_i         (hold_i),
      .drain_i        (drain_i),
      .upd_hold_i     (upd_hold_i),
      .upd_prea_i     (1'b0),
      .stop_i         (hold_i || upd_hold_i),
      .pre_hold_i     (pre_hold_i),
      .refresh_debt_i ('0),
      .refresh_cfg_i  ('0),
      .rd_pick_valid_o(rd_pick_valid_o),
      .rd_pick_idx_o  (rd_pick_idx_o),
      .rd_pick_check_o(rd_pick_check_o),
      .ecc_slot_o     (ecc_slot_o),
      .wr_pick_valid_o(wr_pick_valid_o),
      .wr_pick_idx_o  (wr_pick_idx_o),
      .slot_o         (slot_o),
      .hit_pending_o  (hit_pending_o)
  );

  logic data_idle;

  ydm_timing u_timing (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .tset_prog_i (tset_prog_i),
      .tset_load_i (tset_load_i),
      .tset_point_i(tset_point_i),
      .tset_o      (tset),
      .slot_i      (slot_o),
      .power_i     (power_i),
      .seq_busy_i  (seq_busy_i),
      .upd_hold_i  (upd_hold_i),
      .init_i      (init_i),
      .rd_expect_i (1'b0),
      .act_rdy_o   (act_rdy),
      .rd_rdy_o    (rd_rdy),
      .wr_rdy_o    (wr_rdy),
      .pre_rdy_o   (pre_rdy),
      .refpb_rdy_o (refpb_rdy),
      .prea_rdy_o  (prea_rdy),
      .refab_rdy_o (refab_rdy),
      .mr_rdy_o    (mr_rdy),
      .power_rdy_o (power_rdy),
      .bank_open_o (bank_open_o),
      .bank_row_o  (bank_row_o),
      .data_idle_o (data_idle),
      .idle_o      (idle_o)
  );

  // the load step is the testbench's own
  logic unused_data_idle;
  assign unused_data_idle = data_idle;

endmodule
