`include "ydm_assert.svh"

module ydm_txq
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic age_stop_i,
    input logic ecc_en_i,
    input logic ecc_wr_ready_i,
    // only the age cap is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ins_valid_i,
    input ins_req_t ins_i,
    input logic ins_fill_i,
    input logic [PIECE_BYTES-1:0] ins_need_i,
    output logic rdq_ok_o,
    output logic wrq_ok_o,
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_i,
    input slot_cmd_t [1:0] slot_i,
    input logic rd_pick_valid_i,
    input logic [RDQ_W-1:0] rd_pick_idx_i,
    input logic rd_pick_check_i,
    input logic wr_pick_valid_i,
    input logic [WRQ_W-1:0] wr_pick_idx_i,
    output logic [RDQ_DEPTH-1:0] rd_valid_o,
    output logic [RDQ_DEPTH-1:0] rd_ready_o,
    output logic [RDQ_DEPTH-1:0] rd_hit_o,
    output logic [RDQ_DEPTH-1:0] rd_urgent_o,
    output dram_addr_t [RDQ_DEPTH-1:0] rd_addr_o,
    output rb_owner_t [RDQ_DEPTH-1:0] rd_owner_o,
    output logic [RDQ_DEPTH-1:0][SEQ_W-1:0] rd_seq_o,
    output logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_o,
    output logic [WRQ_DEPTH-1:0] wr_valid_o,
    output logic [WRQ_DEPTH-1:0] wr_ready_o,
    output logic [WRQ_DEPTH-1:0] wr_hit_o,
    output logic [WRQ_DEPTH-1:0] wr_urgent_o,
    output logic [WRQ_DEPTH-1:0] wr_held_on_o,
    output dram_addr_t [WRQ_DEPTH-1:0] wr_addr_o,
    output logic [WRQ_DEPTH-1:0][SEQ_W-1:0] wr_seq_o,
    output logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_o,
    output logic [WRQ_DEPTH-1:0] wr_cas_block_o,
    output logic [WRQ_DEPTH-1:0] wr_check_o,
    output logic [WRQ_DEPTH-1:0] wr_gather_o,
    output logic [RDQ_W:0] rd_count_o,
    output logic [WRQ_W:0] wr_count_o,
    output logic ins_s1_valid_o,
    output logic [PORT_W-1:0] ins_s1_port_o,
    output logic wb_we_o,
    output logic wb_merge_o,
    output logic [WRQ_W-1:0] wb_slot_o,
    output logic fwd_req_valid_o,
    output logic [WRQ_W-1:0] fwd_req_slot_o,
    output rb_owner_t fwd_req_owner_o,
    output logic [ECC_WORDS-1:0] fwd_req_need_o,
    input logic fwd_req_ready_i,
    input logic fwd_done_i,
    input logic [WRQ_W-1:0] fwd_done_slot_i,
    input logic fill_done_i,
    input logic [WRQ_W-1:0] fill_done_slot_i,
    output logic [RDQ_DEPTH-1:0] rd_fill_o,

    // inline ecc read side
    output ecc_group_t ecc_group_o,
    input logic ecc_hit_i,
    input logic [ECC_LINE_W-1:0] ecc_line_i,
    input logic ecc_free_i,
    input ecc_alloc_t ecc_alloc_i,
    input ecc_alloc_t ecc_prev_i,
    input logic ecc_evict_i,
    input logic [ECC_LINE_W-1:0] ecc_victim_i,
    output logic [RDQ_DEPTH-1:0] rd_checked_o,
    output logic [RDQ_DEPTH-1:0][ECC_LINE_W-1:0] rd_ecc_line_o,
    output logic [RDQ_DEPTH-1:0] rd_own_check_o,
    output logic [RDQ_DEPTH-1:0][ECC_WORDS-1:0] rd_need_o,
    output logic ecc_keep_o,
    output logic [ECC_LINE_W-1:0] ecc_keep_line_o
);

  localparam int unsigned AGE_W = $bits(sched_cfg_i.age_cap);

  logic [AGE_W-1:0] now;
  logic [RDQ_DEPTH-1:0] rd_match;
  logic [RDQ_DEPTH-1:0] rd_free;
  logic [RDQ_DEPTH-1:0] rd_hold;
  logic [RDQ_DEPTH-1:0][WRQ_W-1:0] rd_hold_idx;
  logic [RDQ_DEPTH-1:0] rd_age_urgent;
  logic rd_alloc;
  logic [RDQ_W-1:0] rd_alloc_idx;
  rb_owner_t rd_alloc_owner;
  logic rd_alloc_fill;
  logic [PIECE_BYTES-1:0] rd_alloc_need;
  logic [SEQ_W-1:0] new_rd_seq;
  logic new_fill;
  logic [WRQ_DEPTH-1:0] wr_fill;
  logic [WRQ_DEPTH-1:0] wr_partial;
  logic rd_alloc_hold;
  logic [WRQ_DEPTH-1:0] wr_match;
  logic [WRQ_DEPTH-1:0] wr_cover;
  logic [WRQ_DEPTH-1:0] wr_group;
  logic [WRQ_DEPTH-1:0] wr_alloc_group;
  logic [WRQ_DEPTH-1:0] wr_keep;
  logic [WRQ_DEPTH-1:0] wr_latest;
  logic [WRQ_DEPTH-1:0] wr_pinned;
  logic [WRQ_DEPTH-1:0] wr_pin_full;
  logic [WRQ_DEPTH-1:0] wr_free;
  logic [WRQ_DEPTH-1:0][RDQ_DEPTH-1:0] wr_war;
  logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_waw;
  logic [WRQ_DEPTH-1:0] wr_age_urgent;
  logic [WRQ_DEPTH-1:0] wr_refuse;
  logic [WRQ_DEPTH-1:0] wr_left;
  logic wr_alloc;
  logic [WRQ_W-1:0] wr_alloc_idx;
  logic [RDQ_DEPTH-1:0] wr_alloc_war;
  logic [WRQ_DEPTH-1:0] wr_alloc_waw;
  logic wr_merge;
  logic wr_pin;
  logic [WRQ_W-1:0] latest_idx;
  dram_addr_t new_addr;
  logic [PIECE_BYTES-1:0] new_mask;
  logic [SEQ_W-1:0] new_seq;
  logic new_hit;
  logic [AGE_W-1:0] new_deadline;
  logic new_urgent;
  logic new_checked;
  logic [ECC_LINE_W-1:0] new_ecc_line;

  // only a data rd takes a read out of the queue
  logic rd_data_pick;

  assign rd_data_pick = rd_pick_valid_i && !rd_pick_check_i;

  // insertion pipeline
  ydm_txq_ins #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH),
      .AGE_W    (AGE_W)
  ) u_ins (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .age_cap_i      (sched_cfg_i.age_cap),
      .age_stop_i     (age_stop_i),
      .ecc_en_i       (ecc_en_i),
      .ins_valid_i    (ins_valid_i),
      .ins_i          (ins_i),
      .ins_fill_i     (ins_fill_i),
      .ins_need_i     (ins_need_i),
      .rdq_ok_o       (rdq_ok_o),
      .wrq_ok_o       (wrq_ok_o),
      .bank_open_i    (bank_open_i),
      .bank_row_i     (bank_row_i),
      .slot_i         (slot_i),
      .wr_pick_valid_i(wr_pick_valid_i),
      .wr_pick_idx_i  (wr_pick_idx_i),
      .fwd_req_ready_i(fwd_req_ready_i),
      .now_o          (now),
      .rd_valid_i     (rd_valid_o),
      .rd_match_i     (rd_match),
      .rd_free_i      (rd_free),
      .rd_count_i     (rd_count_o),
      .rd_alloc_o     (rd_alloc),
      .rd_alloc_idx_o (rd_alloc_idx),
      .rd_owner_o     (rd_alloc_owner),
      .rd_fill_o      (rd_alloc_fill),
      .rd_need_o      (rd_alloc_need),
      .rd_hold_o      (rd_alloc_hold),
      .wr_valid_i     (wr_valid_o),
      .wr_match_i     (wr_match),
      .wr_cover_i     (wr_cover),
      .wr_group_i     (wr_group),
      .wr_check_i     (wr_check_o),
      .wr_latest_i    (wr_latest),
      .wr_pinned_i    (wr_pinned),
      .wr_pin_full_i  (wr_pin_full),
      .wr_refuse_i    (wr_refuse),
      .wr_left_i      (wr_left),
      .wr_fill_i      (wr_fill),
      .wr_partial_i   (wr_partial),
      .wr_free_i      (wr_free),
      .wr_count_i     (wr_count_o),
      .wr_alloc_o     (wr_alloc),
      .wr_alloc_idx_o (wr_alloc_idx),
      .wr_war_o       (wr_alloc_war),
      .wr_waw_o       (wr_alloc_waw),
      .wr_group_o     (wr_alloc_group),
      .wr_keep_o      (wr_keep),
      .wr_merge_o     (wr_merge),
      .wr_pin_o       (wr_pin),
      .latest_idx_o   (latest_idx),
      .wr_cas_block_o (wr_cas_block_o),
      .new_addr_o     (new_addr),
      .new_mask_o     (new_mask),
      .new_seq_o      (new_seq),
      .new_rd_seq_o   (new_rd_seq),
      .new_fill_o     (new_fill),
      .new_hit_o      (new_hit),
      .new_deadline_o (new_deadline),
      .new_urgent_o   (new_urgent),
      .ecc_group_o    (ecc_group_o),
      .ecc_hit_i      (ecc_hit_i),
      .ecc_line_i     (ecc_line_i),
      .ecc_alloc_i    (ecc_alloc_i),
      .ecc_prev_i     (ecc_prev_i),
      .new_checked_o  (new_checked),
      .new_ecc_line_o (new_ecc_line),
      .ins_s1_valid_o (ins_s1_valid_o),
      .ins_s1_port_o  (ins_s1_port_o),
      .wb_we_o        (wb_we_o),
      .wb_slot_o      (wb_slot_o),
      .fwd_req_valid_o(fwd_req_valid_o),
      .fwd_req_slot_o (fwd_req_slot_o),
      .fwd_req_owner_o(fwd_req_owner_o),
      .fwd_req_need_o (fwd_req_need_o)
  );

  // read queue
  ydm_txq_rd #(
      .DEPTH   (RDQ_DEPTH),
      .WR_DEPTH(WRQ_DEPTH),
      .AGE_W   (AGE_W)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_i           (now),
      .slot_i          (slot_i),
      .ecc_en_i        (ecc_en_i),
      .cam_addr_i      (ins_i.addr),
      .match_o         (rd_match),
      .alloc_i         (rd_alloc),
      .alloc_idx_i     (rd_alloc_idx),
      .alloc_addr_i    (new_addr),
      .alloc_owner_i   (rd_alloc_owner),
      .alloc_fill_i    (rd_alloc_fill),
      .alloc_seq_i     (new_rd_seq),
      .alloc_hit_i     (new_hit),
      .alloc_hold_i    (rd_alloc_hold),
      .alloc_hold_idx_i(latest_idx),
      .alloc_deadline_i(new_deadline),
      .alloc_urgent_i  (new_urgent),
      .alloc_checked_i (new_checked),
      .alloc_line_i    (new_ecc_line),
      .alloc_need_i    (rd_alloc_need),
      .cache_alloc_i   (ecc_alloc_i),
      .cache_evict_i   (ecc_evict_i),
      .cache_victim_i  (ecc_victim_i),
      .line_free_i     (ecc_free_i),
      .pick_valid_i    (rd_pick_valid_i),
      .pick_idx_i      (rd_pick_idx_i),
      .pick_check_i    (rd_pick_check_i),
      .wr_pick_valid_i (wr_pick_valid_i),
      .wr_pick_idx_i   (wr_pick_idx_i),
      .wr_gone_i       (wr_gather_o),
      .urgent_i        (rd_urgent_o),
      .valid_o         (rd_valid_o),
      .ready_o         (rd_ready_o),
      .hit_o           (rd_hit_o),
      .addr_o          (rd_addr_o),
      .owner_o         (rd_owner_o),
      .seq_o           (rd_seq_o),
      .older_o         (rd_older_o),
      .count_o         (rd_count_o),
      .hold_o          (rd_hold),
      .hold_idx_o      (rd_hold_idx),
      .age_urgent_o    (rd_age_urgent),
      .free_o          (rd_free),
      .checked_o       (rd_checked_o),
      .line_o          (rd_ecc_line_o),
      .own_check_o     (rd_own_check_o),
      .need_o          (rd_need_o),
      .fill_o          (rd_fill_o),
      .keep_o          (ecc_keep_o),
      .keep_line_o     (ecc_keep_line_o)
  );

  // write queue
  ydm_txq_wr #(
      .DEPTH   (WRQ_DEPTH),
      .RD_DEPTH(RDQ_DEPTH),
      .AGE_W   (AGE_W)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_i           (now),
      .slot_i          (slot_i),
      .ecc_en_i        (ecc_en_i),
      .ecc_wr_ready_i  (ecc_wr_ready_i),
      .urgent_i        (wr_urgent_o),
      .cam_addr_i      (ins_i.addr),
      .cam_need_i      (ins_need_i),
      .match_o         (wr_match),
      .cover_o         (wr_cover),
      .group_o         (wr_group),
      .alloc_i         (wr_alloc),
      .alloc_idx_i     (wr_alloc_idx),
      .alloc_addr_i    (new_addr),
      .alloc_mask_i    (new_mask),
      .alloc_seq_i     (new_seq),
      .alloc_hit_i     (new_hit),
      .alloc_war_i     (wr_alloc_war),
      .alloc_waw_i     (wr_alloc_waw),
      .alloc_deadline_i(new_deadline),
      .alloc_urgent_i  (new_urgent),
      .alloc_group_i   (wr_alloc_group),
      .alloc_fill_i    (new_fill),
      .fill_done_i     (fill_done_i),
      .fill_done_idx_i (fill_done_slot_i),
      .merge_i         (wr_merge),
      .merge_idx_i     (latest_idx),
      .pin_i           (wr_pin),
      .pin_idx_i       (latest_idx),
      .unpin_i         (fwd_done_i),
      .unpin_idx_i     (fwd_done_slot_i),
      .rd_pick_valid_i (rd_data_pick),
      .rd_pick_idx_i   (rd_pick_idx_i),
      .pick_valid_i    (wr_pick_valid_i),
      .pick_idx_i      (wr_pick_idx_i),
      .keep_i          (wr_keep & ~wr_left),
      .valid_o         (wr_valid_o),
      .ready_o         (wr_ready_o),
      .hit_o           (wr_hit_o),
      .addr_o          (wr_addr_o),
      .seq_o           (wr_seq_o),
      .older_o         (wr_older_o),
      .count_o         (wr_count_o),
      .latest_o        (wr_latest),
      .pinned_o        (wr_pinned),
      .pin_full_o      (wr_pin_full),
      .free_o          (wr_free),
      .war_o           (wr_war),
      .waw_o           (wr_waw),
      .age_urgent_o    (wr_age_urgent),
      .check_o         (wr_check_o),
      .fill_o          (wr_fill),
      .partial_o       (wr_partial),
      .gather_o        (wr_gather_o),
      .left_o          (wr_left)
  );

  assign wb_merge_o = wr_merge;

  // urgency
  ydm_txq_urg #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_urg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_valid_i     (rd_valid_o),
      .rd_age_urgent_i(rd_age_urgent),
      .rd_hold_i      (rd_hold),
      .rd_hold_idx_i  (rd_hold_idx),
      .wr_valid_i     (wr_valid_o),
      .wr_age_urgent_i(wr_age_urgent),
      .wr_war_i       (wr_war),
      .wr_waw_i       (wr_waw),
      .rd_urgent_o    (rd_urgent_o),
      .wr_urgent_o    (wr_urgent_o),
      .wr_held_on_o   (wr_held_on_o),
      .wr_refuse_o    (wr_refuse)
  );

  // checks
`ifdef YDM_ASSERT_ON
  logic [WRQ_DEPTH-1:0] war_bad;
  logic [RDQ_DEPTH-1:0] hold_bad;

  // Arrival tags for the checks only. They count pieces like the sequence numbers but do
  // not wrap within a run, so the order checks hold however long an entry waits.
  localparam int unsigned TAG_W = 32;

  logic [TAG_W-1:0] arrival_q;
  logic [RDQ_DEPTH-1:0][TAG_W-1:0] rd_tag_q;
  logic [WRQ_DEPTH-1:0][TAG_W-1:0] wr_tag_q;
  logic [RDQ_DEPTH-1:0] rd_seq_bad;
  logic [WRQ_DEPTH-1:0] wr_seq_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q <= '0;
      rd_tag_q  <= '0;
      wr_tag_q  <= '0;
    end else begin
      // a fill and its write take two arrivals
      if (rd_alloc || wr_alloc || wr_merge || wr_pin) begin
        arrival_q <= arrival_q + 1'b1 + TAG_W'(new_fill);
      end
      if (rd_alloc) begin
        rd_tag_q[rd_alloc_idx] <= arrival_q;
      end
      if (wr_alloc) begin
        wr_tag_q[wr_alloc_idx] <= arrival_q + TAG_W'(new_fill);
      end
    end
  end

  for (genvar read = 0; read < RDQ_DEPTH; read++) begin : g_rd_seq
    assign rd_seq_bad[read] = rd_valid_o[read] && (rd_seq_o[read] != rd_tag_q[read][SEQ_W-1:0]);
  end

  for (genvar write = 0; write < WRQ_DEPTH; write++) begin : g_wr_seq
    assign wr_seq_bad[write] = wr_valid_o[write] && (wr_seq_o[write] != wr_tag_q[write][SEQ_W-1:0]);
  end

  // last cycle's picks and allocations
  logic rd_gone_q;
  logic [RDQ_W-1:0] rd_gone_idx_q;
  logic [WRQ_DEPTH-1:0] wr_gone_q;
  logic [RDQ_DEPTH-1:0] rd_new_q;
  logic [WRQ_DEPTH-1:0] wr_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gone_q <= 1'b0;
      rd_gone_idx_q <= '0;
      rd_new_q <= '0;
      wr_new_q <= '0;
    end else begin
      rd_gone_q <= rd_data_pick;
      rd_gone_idx_q <= rd_pick_idx_i;
      rd_new_q <= rd_alloc ? RDQ_DEPTH'(1) << rd_alloc_idx : '0;
      wr_new_q <= wr_alloc ? WRQ_DEPTH'(1) << wr_alloc_idx : '0;
    end
  end

  // entries freed in the last cycle, by a pick or by the check WR that carried them
  assign wr_gone_q = wr_gather_o;

  // Every dependency names a valid, older entry to the same address. The only exception is
  // an entry allocated in the last cycle that names the entry picked in that cycle, and that
  // bit is cleared at the end of this cycle.
  logic [WRQ_DEPTH-1:0] war_stale_bad;
  logic [WRQ_DEPTH-1:0] waw_stale_bad;
  logic [RDQ_DEPTH-1:0] hold_stale_bad;

  always_comb begin
    war_bad = '0;
    hold_bad = '0;
    war_stale_bad = '0;
    waw_stale_bad = '0;
    hold_stale_bad = '0;
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      for (int read = 0; read < RDQ_DEPTH; read++) begin
        if (wr_valid_o[write] && wr_war[write][read] && !rd_valid_o[read]
            && !(wr_new_q[write] && rd_gone_q && rd_gone_idx_q == RDQ_W'(read))) begin
          war_stale_bad[write] = 1'b1;
        end
        if (wr_valid_o[write] && wr_war[write][read] && rd_valid_o[read]
            && (rd_addr_o[read] != wr_addr_o[write] || rd_tag_q[read] >= wr_tag_q[write])) begin
          war_bad[write] = 1'b1;
        end
      end
      for (int other = 0; other < WRQ_DEPTH; other++) begin
        if (wr_valid_o[write] && wr_waw[write][other] && !wr_valid_o[other]
            && !((wr_new_q[write] || ecc_en_i) && wr_gone_q[other])) begin
          waw_stale_bad[write] = 1'b1;
        end
      end
    end
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      if (rd_hold[read] && !wr_valid_o[rd_hold_idx[read]]
          && !((rd_new_q[read] || ecc_en_i) && wr_gone_q[rd_hold_idx[read]])) begin
        hold_stale_bad[read] = 1'b1;
      end
      if (rd_hold[read] && wr_valid_o[rd_hold_idx[read]]
          && (wr_addr_o[rd_hold_idx[read]] != rd_addr_o[read]
          || wr_tag_q[rd_hold_idx[read]] >= rd_tag_q[read])) begin
        hold_bad[read] = 1'b1;
      end
    end
  end

  // a check-pending write that waits for a data WR of its group or for payload room
  logic [WRQ_DEPTH-1:0] wr_check_wait;

  assign wr_check_wait = wr_check_o & (u_wr.wr_wait_q | {WRQ_DEPTH{!ecc_wr_ready_i}});

  // an entry held back only by such a stale bit
  logic [RDQ_DEPTH-1:0] rd_stale;
  logic [WRQ_DEPTH-1:0] wr_stale;

  for (genvar read = 0; read < RDQ_DEPTH; read++) begin : g_rd_stale
    assign rd_stale[read] = rd_hold[read] && !wr_valid_o[rd_hold_idx[read]];
  end

  // with inline ecc a read may wait for a free cache line, which the progress bound covers
  logic [RDQ_DEPTH-1:0] rd_line_wait;

  assign rd_line_wait = rd_valid_o & ~rd_checked_o & {RDQ_DEPTH{ecc_en_i && !ecc_free_i}};

  for (genvar write = 0; write < WRQ_DEPTH; write++) begin : g_wr_stale
    assign wr_stale[write] = |(wr_war[write] & ~rd_valid_o) || |(wr_waw[write] & ~wr_valid_o);
  end
`endif

  `YDM_ASSERT(rd_seq_a, rd_seq_bad == '0)
  `YDM_ASSERT(wr_seq_a, wr_seq_bad == '0)
  `YDM_ASSERT(war_older_a, war_bad == '0)
  `YDM_ASSERT(hold_older_a, hold_bad == '0)
  `YDM_ASSERT(stale_one_cycle_a,
              (war_stale_bad == '0) && (waw_stale_bad == '0) && (hold_stale_bad == '0))
  `YDM_ASSERT(rd_pick_ready_a,
              !rd_pick_valid_i || (rd_valid_o[rd_pick_idx_i] && rd_ready_o[rd_pick_idx_i]))
  `YDM_ASSERT(wr_pick_ready_a,
              !wr_pick_valid_i || (wr_valid_o[wr_pick_idx_i] && wr_ready_o[wr_pick_idx_i]))
  `YDM_ASSERT(wr_pick_unblocked_a, !wr_pick_valid_i || (!wr_cas_block_o[wr_pick_idx_i]))
  `YDM_ASSERT(block_count_a, $countones(wr_cas_block_o) <= 2)
  `YDM_ASSERT(refused_kept_a, !((wr_merge || wr_pin) && wr_refuse[latest_idx]))
  `YDM_ASSERT(fwd_valid_a, !fwd_req_valid_o || (fwd_req_ready_i))
  `YDM_ASSERT_KNOWN(rdq_ok_known_a, rdq_ok_o)
  `YDM_ASSERT_KNOWN(wrq_ok_known_a, wrq_ok_o)


  // ordering checks on the arrival tags
`ifdef YDM_ASSERT_ON
  localparam logic [TAG_W-1:0] SEQ_SPAN = TAG_W'(2 ** (SEQ_W - 1));

  logic [RDQ_DEPTH-1:0] rd_valid_prev_q;
  logic [RDQ_DEPTH-1:0] rd_keep_prev_q;
  logic [WRQ_DEPTH-1:0] wr_valid_prev_q;
  logic [WRQ_DEPTH-1:0] wr_keep_prev_q;
  logic [RDQ_DEPTH-1:0] rd_span_bad;
  logic [WRQ_DEPTH-1:0] wr_span_bad;
  logic rd_issue_bad;
  logic wr_issue_bad;
  logic fwd_bad;
  logic merge_bad;
  logic [WRQ_DEPTH-1:0] latest_old;
  logic [RDQ_DEPTH-1:0] rd_oldest;
  logic [WRQ_DEPTH-1:0] wr_oldest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_prev_q <= '0;
      rd_keep_prev_q  <= '0;
      wr_valid_prev_q <= '0;
      wr_keep_prev_q  <= '0;
    end else begin
      rd_valid_prev_q <= rd_valid_o;
      rd_keep_prev_q  <= rd_valid_o & ~(rd_data_pick ? RDQ_DEPTH'(1) << rd_pick_idx_i : '0);
      wr_valid_prev_q <= wr_valid_o;
      wr_keep_prev_q  <= wr_valid_o & ~u_wr.gather;
    end
  end

  // Sequence numbers order the entries only while they span less than half the number range.
  for (genvar read = 0; read < RDQ_DEPTH; read++) begin : g_rd_span
    assign rd_span_bad[read] = rd_valid_o[read] && ((arrival_q - rd_tag_q[read]) >= SEQ_SPAN);
  end

  for (genvar write = 0; write < WRQ_DEPTH; write++) begin : g_wr_span
    assign wr_span_bad[write] = wr_valid_o[write] && ((arrival_q - wr_tag_q[write]) >= SEQ_SPAN);
  end

  always_comb begin
    rd_issue_bad = 1'b0;
    wr_issue_bad = 1'b0;
    fwd_bad = 1'b0;
    merge_bad = 1'b0;
    latest_old = '0;

    // a RD issues after every older write to its address
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      if (rd_pick_valid_i && wr_valid_o[write] && wr_addr_o[write] == rd_addr_o[rd_pick_idx_i]
          && wr_tag_q[write] < rd_tag_q[rd_pick_idx_i]) begin
        rd_issue_bad = 1'b1;
      end
    end

    // a WR issues after every older read and write to its address
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      if (wr_pick_valid_i && rd_valid_o[read] && rd_addr_o[read] == wr_addr_o[wr_pick_idx_i]
          && rd_tag_q[read] < wr_tag_q[wr_pick_idx_i]) begin
        wr_issue_bad = 1'b1;
      end
    end
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      if (wr_pick_valid_i && wr_valid_o[write] && wr_addr_o[write] == wr_addr_o[wr_pick_idx_i]
          && wr_tag_q[write] < wr_tag_q[wr_pick_idx_i]) begin
        wr_issue_bad = 1'b1;
      end
    end

    // forward and merge only from the latest write to the address
    if (fwd_req_valid_o && (!wr_valid_o[fwd_req_slot_o] || wr_addr_o[fwd_req_slot_o] != new_addr
        || (rd_alloc_need & ~u_wr.wr_mask_q[fwd_req_slot_o]) != '0
        || (wr_pick_valid_i && wr_pick_idx_i == fwd_req_slot_o))) begin
      fwd_bad = 1'b1;
    end
    if (wr_merge && (!wr_valid_o[latest_idx] || wr_addr_o[latest_idx] != new_addr
        || (wr_pick_valid_i && wr_pick_idx_i == latest_idx))) begin
      merge_bad = 1'b1;
    end
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      if (wr_valid_o[write] && wr_addr_o[write] == new_addr
          && ((fwd_req_valid_o && wr_tag_q[write] > wr_tag_q[fwd_req_slot_o])
          || (wr_merge && wr_tag_q[write] > wr_tag_q[latest_idx]))) begin
        fwd_bad = 1'b1;
      end
    end
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      if (wr_merge && rd_valid_o[read] && rd_addr_o[read] == new_addr) begin
        merge_bad = 1'b1;
      end
    end

    // the latest mark sits on the youngest write to the address
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      for (int other = 0; other < WRQ_DEPTH; other++) begin
        if (wr_valid_o[write] && wr_valid_o[other] && wr_latest[write]
            && wr_addr_o[other] == wr_addr_o[write] && wr_tag_q[other] > wr_tag_q[write]) begin
          latest_old[write] = 1'b1;
        end
      end
    end

    // oldest entry of both queues
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      rd_oldest[read] = rd_valid_o[read];
      for (int other = 0; other < RDQ_DEPTH; other++) begin
        if (rd_valid_o[other] && rd_tag_q[other] < rd_tag_q[read]) begin
          rd_oldest[read] = 1'b0;
        end
      end
      for (int write = 0; write < WRQ_DEPTH; write++) begin
        if (wr_valid_o[write] && wr_tag_q[write] < rd_tag_q[read]) begin
          rd_oldest[read] = 1'b0;
        end
      end
    end
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      wr_oldest[write] = wr_valid_o[write];
      for (int read = 0; read < RDQ_DEPTH; read++) begin
        if (rd_valid_o[read] && rd_tag_q[read] < wr_tag_q[write]) begin
          wr_oldest[write] = 1'b0;
        end
      end
      for (int other = 0; other < WRQ_DEPTH; other++) begin
        if (wr_valid_o[other] && wr_tag_q[other] < wr_tag_q[write]) begin
          wr_oldest[write] = 1'b0;
        end
      end
    end
  end
`endif

  `YDM_ASSERT(seq_span_a, (rd_span_bad == '0) && (wr_span_bad == '0))
  `YDM_ASSERT(rd_after_write_a, !rd_issue_bad)
  `YDM_ASSERT(wr_in_order_a, !wr_issue_bad)
  `YDM_ASSERT(fwd_latest_a, !fwd_bad)
  `YDM_ASSERT(merge_latest_a, !merge_bad)
  `YDM_ASSERT(latest_youngest_a, latest_old == '0)
  `YDM_ASSERT(
      oldest_free_a,
      ((rd_oldest & ~rd_ready_o & ~rd_stale & ~rd_line_wait) == '0) &&
      ((wr_oldest & ~wr_ready_o & ~wr_pinned & ~wr_stale & ~wr_check_wait & ~wr_fill) == '0))
  `YDM_ASSERT(
      piece_once_a,
      (32'(rd_alloc) + 32'(wr_alloc) + 32'(wr_merge) + 32'(wr_pin)) ==
      32'(u_ins.s2_valid_q) + 32'(new_fill))
  `YDM_ASSERT(rd_kept_a, (rd_valid_prev_q & ~rd_valid_o) == (rd_valid_prev_q & ~rd_keep_prev_q))
  `YDM_ASSERT(wr_kept_a, (wr_valid_prev_q & ~wr_valid_o) == (wr_valid_prev_q & ~wr_keep_prev_q))
  `YDM_ASSERT(rd_alloc_once_a, !rd_alloc || (!rd_valid_o[rd_alloc_idx]))
  `YDM_ASSERT(wr_alloc_once_a, !wr_alloc || (!wr_valid_o[wr_alloc_idx]))

endmodule
