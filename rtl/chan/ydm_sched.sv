`include "ydm_assert.svh"

module ydm_sched
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input sched_cfg_t sched_cfg_i,
    // the timing engine's ready bits carry every spacing, tRC bounds the modes
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_set_t tset_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RDQ_DEPTH-1:0] rd_valid_i,
    input logic [RDQ_DEPTH-1:0] rd_ready_i,
    input logic [RDQ_DEPTH-1:0] rd_hit_i,
    input logic [RDQ_DEPTH-1:0] rd_urgent_i,
    input dram_addr_t [RDQ_DEPTH-1:0] rd_addr_i,
    input rb_owner_t [RDQ_DEPTH-1:0] rd_owner_i,
    input logic [RDQ_DEPTH-1:0][SEQ_W-1:0] rd_seq_i,
    input logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_i,
    input logic ecc_en_i,
    input logic [RDQ_DEPTH-1:0] rd_checked_i,
    input logic [RDQ_DEPTH-1:0][ECC_LINE_W-1:0] rd_ecc_line_i,
    input logic [RDQ_DEPTH-1:0] rd_own_check_i,
    input logic [RDQ_DEPTH-1:0][ECC_WORDS-1:0] rd_need_i,
    input logic [RDQ_DEPTH-1:0] rd_fill_i,
    input logic [WRQ_DEPTH-1:0] wr_valid_i,
    input logic [WRQ_DEPTH-1:0] wr_ready_i,
    input logic [WRQ_DEPTH-1:0] wr_hit_i,
    input logic [WRQ_DEPTH-1:0] wr_urgent_i,
    input logic [WRQ_DEPTH-1:0] wr_held_on_i,
    input dram_addr_t [WRQ_DEPTH-1:0] wr_addr_i,
    input logic [WRQ_DEPTH-1:0][SEQ_W-1:0] wr_seq_i,
    input logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_i,
    input logic [WRQ_DEPTH-1:0] wr_cas_block_i,
    input logic [WRQ_DEPTH-1:0] wr_check_i,
    input logic [RDQ_W:0] rd_count_i,
    input logic [WRQ_W:0] wr_count_i,
    input logic fast_valid_i,
    input dram_addr_t fast_addr_i,
    input logic [NUM_BANKS-1:0] act_rdy_i,
    input logic [NUM_BANKS-1:0] rd_rdy_i,
    input logic [NUM_BANKS-1:0] wr_rdy_i,
    input logic [NUM_BANKS-1:0] pre_rdy_i,
    input logic [NUM_BANKS-1:0] refpb_rdy_i,
    input logic prea_rdy_i,
    input logic refab_rdy_i,
    input logic mr_rdy_i,
    input logic power_rdy_i,
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic [NUM_BANKS-1:0] bank_block_i,
    input logic maint_req_i,
    input phy_cmd_t maint_cmd_i,
    input logic maint_urgent_i,
    output logic maint_gnt_o,
    input logic seq_cmd_req_i,
    input phy_cmd_t seq_cmd_i,
    output logic seq_cmd_gnt_o,
    input logic hold_i,
    input logic drain_i,
    input logic upd_hold_i,
    input logic upd_prea_i,
    input logic stop_i,
    input logic pre_hold_i,
    // the refresh debt and settings give the repayment after a hold, for the checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [7:0] refresh_debt_i,
    input refresh_cfg_t refresh_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic rd_pick_valid_o,
    output logic [RDQ_W-1:0] rd_pick_idx_o,
    output logic rd_pick_check_o,
    output logic wr_pick_valid_o,
    output logic [WRQ_W-1:0] wr_pick_idx_o,
    output slot_cmd_t [1:0] slot_o,
    output ecc_slot_t [1:0] ecc_slot_o,
    output logic [NUM_BANKS-1:0] hit_pending_o
);

  logic write_mode;
  logic act_write;
  logic act_other;
  logic fresh_rd_hit_q, fresh_wr_hit_q;

  // stage 1, queue ready vectors
  logic [NUM_BANKS-1:0] rd_has, rd_hit_bank, rd_miss_bank, rd_queued_hit;
  // only queued writes bar the fast path
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0] rd_queued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0] wr_has, wr_hit_bank, wr_miss_bank, wr_queued, wr_queued_hit;
  logic rd_eligible, wr_eligible;
  logic [RDQ_DEPTH-1:0] rd_cas_q, rd_act_q, rd_act_alt_q, rd_urgent_q;
  logic [WRQ_DEPTH-1:0] wr_cas_q, wr_act_q, wr_act_alt_q, wr_urgent_q;
  logic [NUM_BANKS-1:0] rd_cas_bank_q, wr_cas_bank_q, rd_act_bank_q, wr_act_bank_q;

  // Rows opened and not yet used by a CAS are kept for it, and the owner queue is noted so
  // that the other mode does not wait on them.
  logic [NUM_BANKS-1:0] fresh_q, fresh_write_q;
  logic [NUM_BANKS-1:0] kept_for_rd, kept_for_wr;

  assign kept_for_rd = fresh_q & ~fresh_write_q;
  assign kept_for_wr = fresh_q & fresh_write_q;

  // Rows opened for the queue of the other mode hold that queue's mode until their CAS, and
  // their hits rank first once the mode has run for tRC, so older hits of a refilling queue
  // cannot push the CAS past its bound. The rank waits for tRC to keep the age order of
  // ordinary traffic, which uses such rows early in the mode anyway.
  logic [NUM_BANKS-1:0] cross_q;
  logic [NUM_BANKS-1:0] cross_for_rd, cross_for_wr;
  logic cross_rd_hit_q, cross_wr_hit_q;
  logic cross_first;

  assign cross_for_rd = cross_q & ~fresh_write_q;
  assign cross_for_wr = cross_q & fresh_write_q;

  // oldest urgent entry of the channel
  localparam int unsigned COUNT_W = (RDQ_W > WRQ_W) ? RDQ_W + 1 : WRQ_W + 1;

  logic oldest_valid, oldest_write, oldest_hit;
  logic [COUNT_W-1:0] oldest_idx;
  logic [NUM_BANKS-1:0] oldest_bank, oldest_miss_bank, oldest_hit_bank;
  logic [RDQ_DEPTH-1:0] rd_oldest;
  logic [WRQ_DEPTH-1:0] wr_oldest;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_oldest[i] = oldest_valid && !oldest_write && (oldest_idx == COUNT_W'(i));
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_oldest[i] = oldest_valid && oldest_write && (oldest_idx == COUNT_W'(i));
    end
  end

  assign oldest_miss_bank = (oldest_valid && !oldest_hit) ? oldest_bank : '0;
  assign oldest_hit_bank  = (oldest_valid && oldest_hit) ? oldest_bank : '0;

  ydm_sched_ready #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_ready (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (rd_valid_i),
      .ready_i      (rd_ready_i),
      .hit_i        (rd_hit_i),
      .urgent_i     (rd_urgent_i),
      .first_i      ('0),
      .oldest_i     (rd_oldest),
      .addr_i       (rd_addr_i),
      .cas_rdy_i    (rd_rdy_i),
      .act_rdy_i    (act_rdy_i),
      .bank_open_i  (bank_open_i),
      .bank_block_i (bank_block_i),
      .oldest_miss_i(oldest_miss_bank),
      .fresh_i      (fresh_q),
      .kept_other_i (kept_for_wr),
      .first_bank_i (cross_first ? cross_for_rd : '0),
      .has_o        (rd_has),
      .hit_o        (rd_hit_bank),
      .miss_o       (rd_miss_bank),
      .queued_o     (rd_queued),
      .queued_hit_o (rd_queued_hit),
      .eligible_o   (rd_eligible),
      .cas_q_o      (rd_cas_q),
      .cas_bank_q_o (rd_cas_bank_q),
      .act_bank_q_o (rd_act_bank_q),
      .act_q_o      (rd_act_q),
      .act_alt_q_o  (rd_act_alt_q),
      .urgent_q_o   (rd_urgent_q)
  );

  ydm_sched_ready #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_ready (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (wr_valid_i),
      .ready_i      (wr_ready_i),
      .hit_i        (wr_hit_i),
      .urgent_i     (wr_urgent_i),
      .first_i      (wr_held_on_i),
      .oldest_i     (wr_oldest),
      .addr_i       (wr_addr_i),
      .cas_rdy_i    (wr_rdy_i),
      .act_rdy_i    (act_rdy_i),
      .bank_open_i  (bank_open_i),
      .bank_block_i (bank_block_i),
      .oldest_miss_i(oldest_miss_bank),
      .fresh_i      (fresh_q),
      .kept_other_i (kept_for_rd),
      .first_bank_i (cross_first ? cross_for_wr : '0),
      .has_o        (wr_has),
      .hit_o        (wr_hit_bank),
      .miss_o       (wr_miss_bank),
      .queued_o     (wr_queued),
      .queued_hit_o (wr_queued_hit),
      .eligible_o   (wr_eligible),
      .cas_q_o      (wr_cas_q),
      .cas_bank_q_o (wr_cas_bank_q),
      .act_bank_q_o (wr_act_bank_q),
      .act_q_o      (wr_act_q),
      .act_alt_q_o  (wr_act_alt_q),
      .urgent_q_o   (wr_urgent_q)
  );

  // picks of the previous cycle
  logic prev_rd_q, prev_wr_q;
  logic [RDQ_W-1:0] prev_rd_idx_q;
  logic [WRQ_W-1:0] prev_wr_idx_q;

  // The modes see the picks a cycle late, to keep the write CAS pick and the merge and forward
  // block behind it off the path into the mode registers.
  ydm_sched_mode #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_mode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_cfg_i    (sched_cfg_i),
      .t_rc_i         (tset_i.t_rc),
      .drain_i        (drain_i),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_i     (rd_ready_i),
      .rd_urgent_i    (rd_urgent_i),
      .rd_hit_i       (rd_hit_i),
      .rd_addr_i      (rd_addr_i),
      .rd_seq_i       (rd_seq_i),
      .rd_older_i     (rd_older_i),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_i     (wr_ready_i),
      .wr_urgent_i    (wr_urgent_i),
      .wr_hit_i       (wr_hit_i),
      .wr_addr_i      (wr_addr_i),
      .wr_seq_i       (wr_seq_i),
      .wr_older_i     (wr_older_i),
      .rd_eligible_i  (rd_eligible),
      .wr_eligible_i  (wr_eligible),
      .rd_count_i     (rd_count_i),
      .wr_count_i     (wr_count_i),
      .rd_pick_valid_i(prev_rd_q),
      .wr_pick_valid_i(prev_wr_q),
      .fresh_rd_hit_i (fresh_rd_hit_q),
      .fresh_wr_hit_i (fresh_wr_hit_q),
      .cross_rd_hit_i (cross_rd_hit_q),
      .cross_wr_hit_i (cross_wr_hit_q),
      .act_other_i    (act_other),
      .write_mode_o   (write_mode),
      .act_write_o    (act_write),
      .cross_first_o  (cross_first),
      .oldest_valid_o (oldest_valid),
      .oldest_write_o (oldest_write),
      .oldest_idx_o   (oldest_idx),
      .oldest_hit_o   (oldest_hit),
      .oldest_bank_o  (oldest_bank)
  );

  // page policy
  logic [NUM_BANKS-1:0] slot_act_bank;
  logic slot_act_write;
  logic [NUM_BANKS-1:0] slot_pre_bank;
  logic slot_pre_urgent;
  logic [NUM_BANKS-1:0] slot_cas_bank;
  logic [NUM_BANKS-1:0] wr_queued_q, oldest_miss_q;
  logic [NUM_BANKS-1:0] conflict_pre;
  logic [NUM_BANKS-1:0] close_ok;

  ydm_sched_page u_page (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sched_cfg_i   (sched_cfg_i),
      .act_i         (slot_act_bank),
      .cas_i         (slot_cas_bank),
      .conflict_pre_i(conflict_pre),
      .close_ok_o    (close_ok)
  );

  // stage 1, precharge requests per bank
  logic [NUM_BANKS-1:0] pre_urgent_d, pre_conflict_d, pre_close_d;
  logic [NUM_BANKS-1:0] pre_urgent_q, pre_conflict_q, pre_close_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic current_has;
      logic chosen_hit;
      logic chosen_miss;
      logic can_close;
      current_has = act_write ? wr_has[b] : rd_has[b];
      chosen_hit = (act_write == current_has) ? wr_hit_bank[b] : rd_hit_bank[b];
      chosen_miss = (act_write == current_has) ? wr_miss_bank[b] : rd_miss_bank[b];
      // The PHY initialization handshake resets the device, and no command may meet it, so an
      // initialization sequence holds the precharges as the timing engine holds its activates.
      can_close = bank_open_i[b] && pre_rdy_i[b] && !bank_block_i[b] && !pre_hold_i;
      // only the oldest urgent miss closes a row out of turn, a kept row included
      pre_urgent_d[b] = can_close && oldest_miss_bank[b];
      pre_conflict_d[b] = can_close && chosen_miss && !chosen_hit && !fresh_q[b] &&
          !oldest_hit_bank[b];
      pre_close_d[b] = can_close && close_ok[b] && !fresh_q[b] && !rd_hit_bank[b] &&
          !wr_hit_bank[b] && !rd_miss_bank[b] && !wr_miss_bank[b];
    end
  end

  // pending hits for the refresh engine
  logic [NUM_BANKS-1:0] hit_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_pending_q <= '0;
    end else begin
      hit_pending_q <= (write_mode ? wr_hit_bank : rd_hit_bank) | oldest_miss_bank;
    end
  end

  assign hit_pending_o = hit_pending_q;

  // stage 2, candidates and first picks
  logic [NUM_BANKS-1:0] cas_bank_block, act_bank_block;
  logic cas_allowed, act_allowed;
  logic rd_cas_valid, wr_cas_valid, rd_act_valid, wr_act_valid;
  logic [RDQ_W-1:0] rd_cas_idx;
  logic [WRQ_W-1:0] wr_cas_idx;
  logic wr_cas_check;
  dram_addr_t rd_cas_addr, rd_act_addr, wr_cas_addr, wr_act_addr;
  rb_owner_t rd_cas_owner;
  ecc_slot_t rd_cas_ecc, wr_cas_ecc;
  logic rd_act_urgent, wr_act_urgent;
  logic [RDQ_DEPTH-1:0] rd_oldest_q;
  logic [WRQ_DEPTH-1:0] wr_oldest_q;

  ydm_sched_select #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_valid_i      (rd_valid_i),
      .rd_ready_i      (rd_ready_i),
      .rd_hit_i        (rd_hit_i),
      .rd_addr_i       (rd_addr_i),
      .rd_owner_i      (rd_owner_i),
      .rd_older_i      (rd_older_i),
      .rd_cas_q_i      (rd_cas_q),
      .rd_act_q_i      (rd_act_q),
      .rd_act_alt_q_i  (rd_act_alt_q),
      .rd_urgent_q_i   (rd_urgent_q),
      .rd_oldest_q_i   (rd_oldest_q),
      .ecc_en_i        (ecc_en_i),
      .rd_checked_i    (rd_checked_i),
      .rd_ecc_line_i   (rd_ecc_line_i),
      .rd_own_check_i  (rd_own_check_i),
      .rd_need_i       (rd_need_i),
      .rd_fill_i       (rd_fill_i),
      .wr_valid_i      (wr_valid_i),
      .wr_ready_i      (wr_ready_i),
      .wr_hit_i        (wr_hit_i),
      .wr_addr_i       (wr_addr_i),
      .wr_older_i      (wr_older_i),
      .wr_cas_block_i  (wr_cas_block_i),
      .wr_check_i      (wr_check_i),
      .wr_cas_q_i      (wr_cas_q),
      .wr_act_q_i      (wr_act_q),
      .wr_act_alt_q_i  (wr_act_alt_q),
      .wr_urgent_q_i   (wr_urgent_q),
      .wr_oldest_q_i   (wr_oldest_q),
      .prev_rd_i       (prev_rd_q),
      .prev_rd_idx_i   (prev_rd_idx_q),
      .prev_wr_i       (prev_wr_q),
      .prev_wr_idx_i   (prev_wr_idx_q),
      .cas_bank_block_i(cas_bank_block),
      .act_bank_block_i(act_bank_block),
      .cas_allowed_i   (cas_allowed),
      .act_allowed_i   (act_allowed),
      .write_mode_i    (write_mode),
      .act_write_i     (act_write),
      .rd_cas_valid_o  (rd_cas_valid),
      .rd_cas_idx_o    (rd_cas_idx),
      .rd_cas_addr_o   (rd_cas_addr),
      .rd_cas_owner_o  (rd_cas_owner),
      .rd_cas_ecc_o    (rd_cas_ecc),
      .wr_cas_valid_o  (wr_cas_valid),
      .wr_cas_idx_o    (wr_cas_idx),
      .wr_cas_addr_o   (wr_cas_addr),
      .wr_cas_check_o  (wr_cas_check),
      .rd_act_valid_o  (rd_act_valid),
      .rd_act_addr_o   (rd_act_addr),
      .rd_act_urgent_o (rd_act_urgent),
      .wr_act_valid_o  (wr_act_valid),
      .wr_act_addr_o   (wr_act_addr),
      .wr_act_urgent_o (wr_act_urgent)
  );

  // a check wr carries its group's check bytes only, the payload comes from the write side
  always_comb begin
    wr_cas_ecc = '0;
    wr_cas_ecc.check = wr_cas_check;
  end

  // activate candidates registered by stage 1, for the fast activate
  logic queue_act;

  assign queue_act = ((act_write ? rd_act_alt_q : rd_act_q) != '0) ||
      ((act_write ? wr_act_q : wr_act_alt_q) != '0);

  // stage 2, slot packing and the slot register
  logic cas_valid;

  ydm_sched_issue #(
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fast_act_en_i   (sched_cfg_i.fast_act_en),
      .act_rdy_i       (act_rdy_i),
      .rd_rdy_i        (rd_rdy_i),
      .wr_rdy_i        (wr_rdy_i),
      .pre_rdy_i       (pre_rdy_i),
      .refpb_rdy_i     (refpb_rdy_i),
      .prea_rdy_i      (prea_rdy_i),
      .refab_rdy_i     (refab_rdy_i),
      .mr_rdy_i        (mr_rdy_i),
      .power_rdy_i     (power_rdy_i),
      .bank_open_i     (bank_open_i),
      .bank_block_i    (bank_block_i),
      .maint_req_i     (maint_req_i),
      .maint_cmd_i     (maint_cmd_i),
      .maint_urgent_i  (maint_urgent_i),
      .maint_gnt_o     (maint_gnt_o),
      .seq_cmd_req_i   (seq_cmd_req_i),
      .seq_cmd_i       (seq_cmd_i),
      .seq_cmd_gnt_o   (seq_cmd_gnt_o),
      .hold_i          (hold_i),
      .upd_hold_i      (upd_hold_i),
      .upd_prea_i      (upd_prea_i),
      .fast_valid_i    (fast_valid_i),
      .fast_addr_i     (fast_addr_i),
      .fast_block_i    (wr_queued_q | oldest_miss_q),
      .queue_act_i     (queue_act),
      .cas_bank_i      (rd_cas_bank_q | wr_cas_bank_q),
      .act_bank_i      (rd_act_bank_q | wr_act_bank_q),
      .cas_bank_block_o(cas_bank_block),
      .act_bank_block_o(act_bank_block),
      .cas_allowed_o   (cas_allowed),
      .act_allowed_o   (act_allowed),
      .write_mode_i    (write_mode),
      .act_write_i     (act_write),
      .rd_cas_valid_i  (rd_cas_valid),
      .rd_cas_addr_i   (rd_cas_addr),
      .rd_cas_owner_i  (rd_cas_owner),
      .rd_cas_ecc_i    (rd_cas_ecc),
      .wr_cas_valid_i  (wr_cas_valid),
      .wr_cas_addr_i   (wr_cas_addr),
      .wr_cas_idx_i    (wr_cas_idx),
      .wr_cas_ecc_i    (wr_cas_ecc),
      .rd_act_valid_i  (rd_act_valid),
      .rd_act_urgent_i (rd_act_urgent),
      .rd_act_addr_i   (rd_act_addr),
      .wr_act_valid_i  (wr_act_valid),
      .wr_act_urgent_i (wr_act_urgent),
      .wr_act_addr_i   (wr_act_addr),
      .pre_urgent_i    (pre_urgent_q),
      .pre_conflict_i  (pre_conflict_q),
      .pre_close_i     (pre_close_q),
      .cas_valid_o     (cas_valid),
      .slot_o          (slot_o),
      .ecc_slot_o      (ecc_slot_o),
      .act_bank_o      (slot_act_bank),
      .act_for_write_o (slot_act_write),
      .pre_bank_o      (slot_pre_bank),
      .pre_urgent_o    (slot_pre_urgent),
      .cas_bank_o      (slot_cas_bank),
      .conflict_pre_o  (conflict_pre)
  );

  // an ACT on the slots for the queue of the other mode
  assign act_other = (slot_act_bank != '0) && (slot_act_write != write_mode);

  // A fast-path piece can be forwarded instead of queued, and then no entry needs its row. A
  // kept row with no queued hit three cycles after its ACT is given up.
  logic [NUM_BANKS-1:0][1:0] fresh_age_q;
  logic [NUM_BANKS-1:0] fresh_lost;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      fresh_lost[b] = (fresh_age_q[b] == 2'd3) && !rd_queued_hit[b] && !wr_queued_hit[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_age_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (slot_act_bank[b]) begin
          fresh_age_q[b] <= '0;
        end else if (fresh_age_q[b] != 2'd3) begin
          fresh_age_q[b] <= fresh_age_q[b] + 1'b1;
        end
      end
    end
  end

  // picks
  assign rd_pick_valid_o = cas_valid && !write_mode;
  assign rd_pick_idx_o   = rd_cas_idx;
  assign rd_pick_check_o = rd_pick_valid_o && rd_cas_ecc.check;
  assign wr_pick_valid_o = cas_valid && write_mode;
  assign wr_pick_idx_o   = wr_cas_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_urgent_q   <= '0;
      pre_conflict_q <= '0;
      pre_close_q    <= '0;
      prev_rd_q      <= 1'b0;
      prev_rd_idx_q  <= '0;
      prev_wr_q      <= 1'b0;
      prev_wr_idx_q  <= '0;
      fresh_q        <= '0;
      fresh_write_q  <= '0;
      fresh_rd_hit_q <= 1'b0;
      fresh_wr_hit_q <= 1'b0;
      cross_q        <= '0;
      cross_rd_hit_q <= 1'b0;
      cross_wr_hit_q <= 1'b0;
      rd_oldest_q    <= '0;
      wr_oldest_q    <= '0;
      wr_queued_q    <= '0;
      oldest_miss_q  <= '0;
    end else begin
      pre_urgent_q   <= pre_urgent_d;
      pre_conflict_q <= pre_conflict_d;
      pre_close_q    <= pre_close_d;
      prev_rd_q      <= rd_pick_valid_o;
      prev_rd_idx_q  <= rd_pick_idx_o;
      prev_wr_q      <= wr_pick_valid_o;
      prev_wr_idx_q  <= wr_pick_idx_o;
      fresh_q        <= slot_act_bank | (fresh_q & ~slot_cas_bank & bank_open_i & ~fresh_lost);
      fresh_write_q  <= slot_act_write ? (fresh_write_q | slot_act_bank) :
          (fresh_write_q & ~slot_act_bank);
      fresh_rd_hit_q <= (fresh_q & rd_hit_bank) != '0;
      fresh_wr_hit_q <= (fresh_q & wr_hit_bank) != '0;
      cross_q        <= (act_other ? slot_act_bank : '0) |
          (cross_q & ~slot_act_bank & ~slot_cas_bank & bank_open_i & ~fresh_lost);
      cross_rd_hit_q <= (cross_for_rd & rd_hit_bank) != '0;
      cross_wr_hit_q <= (cross_for_wr & wr_hit_bank) != '0;
      rd_oldest_q    <= rd_oldest;
      wr_oldest_q    <= wr_oldest;
      wr_queued_q    <= wr_queued;
      oldest_miss_q  <= oldest_miss_bank;
    end
  end

  // checks
`ifdef YDM_ASSERT_ON
  logic rd_on_slots;

  assign rd_on_slots = (slot_o[0].cmd.valid && (slot_o[0].cmd.cmd == CMD_RD)) ||
      (slot_o[1].cmd.valid && (slot_o[1].cmd.cmd == CMD_RD));
`endif

  `YDM_ASSERT(one_pick_a, !(rd_pick_valid_o && wr_pick_valid_o))
  // Stage 2 reads the ecc bits of the entries as they are. No read is picked while a rd is on
  // the slots, so those bits already hold the line broadcast of every check rd issued.
  `YDM_ASSERT(rd_pick_after_broadcast_a, rd_pick_valid_o |-> !rd_on_slots)
  `YDM_ASSERT(ecc_off_slots_a, !ecc_en_i |-> (ecc_slot_o == '0))
  `YDM_ASSERT(
      rd_pick_ready_a,
      rd_pick_valid_o |-> (rd_valid_i[rd_pick_idx_o] && rd_ready_i[rd_pick_idx_o] && rd_hit_i[rd_pick_idx_o]))
  `YDM_ASSERT(
      wr_pick_ready_a,
      wr_pick_valid_o |-> (wr_valid_i[wr_pick_idx_o] && wr_ready_i[wr_pick_idx_o] && wr_hit_i[wr_pick_idx_o] && !wr_cas_block_i[wr_pick_idx_o]))

`ifdef YDM_ASSERT_ON
  // forward-progress checks
  ydm_sched_progress #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_progress (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ecc_en_i          (ecc_en_i),
      .sched_cfg_i       (sched_cfg_i),
      .tset_i            (tset_i),
      .refresh_cfg_i     (refresh_cfg_i),
      .maint_cmd_i       (maint_cmd_i),
      .slot_i            (slot_o),
      .refresh_debt_i    (refresh_debt_i),
      .maint_urgent_i    (maint_urgent_i),
      .maint_gnt_i       (maint_gnt_o),
      .hold_i            (hold_i),
      .upd_hold_i        (upd_hold_i),
      .seq_cmd_req_i     (seq_cmd_req_i),
      .stop_i            (stop_i),
      .oldest_valid_i    (oldest_valid),
      .oldest_write_i    (oldest_write),
      .oldest_idx_i      (oldest_idx),
      .oldest_miss_bank_i(oldest_miss_bank),
      .fresh_i           (fresh_q),
      .act_other_i       (act_other),
      .act_bank_i        (slot_act_bank),
      .pre_bank_i        (slot_pre_bank),
      .pre_urgent_i      (slot_pre_urgent)
  );
`endif

endmodule
