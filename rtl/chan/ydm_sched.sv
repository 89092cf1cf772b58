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
    // the timing engine's ready bits carry every spacing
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
    input logic [WRQ_DEPTH-1:0] wr_valid_i,
    input logic [WRQ_DEPTH-1:0] wr_ready_i,
    input logic [WRQ_DEPTH-1:0] wr_hit_i,
    input logic [WRQ_DEPTH-1:0] wr_urgent_i,
    input dram_addr_t [WRQ_DEPTH-1:0] wr_addr_i,
    input logic [WRQ_DEPTH-1:0][SEQ_W-1:0] wr_seq_i,
    input logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_i,
    input logic [WRQ_DEPTH-1:0] wr_cas_block_i,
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
    output logic rd_pick_valid_o,
    output logic [RDQ_W-1:0] rd_pick_idx_o,
    output logic wr_pick_valid_o,
    output logic [WRQ_W-1:0] wr_pick_idx_o,
    output slot_cmd_t [1:0] slot_o,
    output logic [NUM_BANKS-1:0] hit_pending_o
);

  logic write_mode;
  logic act_write;
  logic fresh_hit_q;

  // stage 1, queue ready vectors
  logic [NUM_BANKS-1:0] rd_has, rd_hit_bank, rd_miss_bank, rd_urgent_miss, rd_urgent_hit;
  logic [NUM_BANKS-1:0] wr_has, wr_hit_bank, wr_miss_bank, wr_urgent_miss, wr_urgent_hit;
  logic [NUM_BANKS-1:0] urgent_miss;
  logic [RDQ_DEPTH-1:0] rd_cas_q, rd_act_q, rd_act_alt_q, rd_urgent_q;
  logic [WRQ_DEPTH-1:0] wr_cas_q, wr_act_q, wr_act_alt_q, wr_urgent_q;
  logic [NUM_BANKS-1:0] rd_cas_bank_q, wr_cas_bank_q, rd_act_bank_q, wr_act_bank_q;

  assign urgent_miss = rd_urgent_miss | wr_urgent_miss;

  // rows opened and not yet used by a CAS
  logic [NUM_BANKS-1:0] fresh_q;

  ydm_sched_ready #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_ready (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (rd_valid_i),
      .ready_i      (rd_ready_i),
      .hit_i        (rd_hit_i),
      .urgent_i     (rd_urgent_i),
      .addr_i       (rd_addr_i),
      .cas_rdy_i    (rd_rdy_i),
      .act_rdy_i    (act_rdy_i),
      .bank_open_i  (bank_open_i),
      .bank_block_i (bank_block_i),
      .urgent_miss_i(urgent_miss),
      .fresh_i      (fresh_q),
      .other_has_i  (wr_has),
      .has_o        (rd_has),
      .hit_o        (rd_hit_bank),
      .miss_o       (rd_miss_bank),
      .urgent_miss_o(rd_urgent_miss),
      .urgent_hit_o (rd_urgent_hit),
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
      .addr_i       (wr_addr_i),
      .cas_rdy_i    (wr_rdy_i),
      .act_rdy_i    (act_rdy_i),
      .bank_open_i  (bank_open_i),
      .bank_block_i (bank_block_i),
      .urgent_miss_i(urgent_miss),
      .fresh_i      (fresh_q),
      .other_has_i  (rd_has),
      .has_o        (wr_has),
      .hit_o        (wr_hit_bank),
      .miss_o       (wr_miss_bank),
      .urgent_miss_o(wr_urgent_miss),
      .urgent_hit_o (wr_urgent_hit),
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

  // read and write modes
  ydm_sched_mode #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_mode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_cfg_i    (sched_cfg_i),
      .drain_i        (drain_i),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_i     (rd_ready_i),
      .rd_urgent_i    (rd_urgent_i),
      .rd_seq_i       (rd_seq_i),
      .rd_older_i     (rd_older_i),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_i     (wr_ready_i),
      .wr_urgent_i    (wr_urgent_i),
      .wr_seq_i       (wr_seq_i),
      .wr_older_i     (wr_older_i),
      .rd_count_i     (rd_count_i),
      .wr_count_i     (wr_count_i),
      .rd_pick_valid_i(rd_pick_valid_o),
      .rd_pick_idx_i  (rd_pick_idx_o),
      .wr_pick_valid_i(wr_pick_valid_o),
      .wr_pick_idx_i  (wr_pick_idx_o),
      .fresh_hit_i    (fresh_hit_q),
      .write_mode_o   (write_mode),
      .act_write_o    (act_write)
  );

  // page policy
  logic [NUM_BANKS-1:0] slot_act_bank;
  logic [NUM_BANKS-1:0] slot_cas_bank;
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
      logic current_urgent_hit;
      logic other_urgent_hit;
      logic current_urgent_miss;
      logic cas_fresh;
      current_has = act_write ? wr_has[b] : rd_has[b];
      chosen_hit = (act_write == current_has) ? wr_hit_bank[b] : rd_hit_bank[b];
      chosen_miss = (act_write == current_has) ? wr_miss_bank[b] : rd_miss_bank[b];
      cas_fresh = fresh_q[b] && (write_mode ? wr_hit_bank[b] : rd_hit_bank[b]);
      can_close = bank_open_i[b] && pre_rdy_i[b] && !bank_block_i[b];
      // an urgent hit keeps its row, except against an urgent miss that the current mode serves
      current_urgent_hit = write_mode ? wr_urgent_hit[b] : rd_urgent_hit[b];
      other_urgent_hit = write_mode ? rd_urgent_hit[b] : wr_urgent_hit[b];
      current_urgent_miss = write_mode ? wr_urgent_miss[b] : rd_urgent_miss[b];
      pre_urgent_d[b] = can_close && !current_urgent_hit &&
          (current_urgent_miss || (urgent_miss[b] && !other_urgent_hit)) &&
          !cas_fresh;
      pre_conflict_d[b] = can_close && chosen_miss && !chosen_hit && !rd_urgent_hit[b] &&
          !wr_urgent_hit[b] && !cas_fresh;
      pre_close_d[b] = can_close && close_ok[b] && !rd_hit_bank[b] && !wr_hit_bank[b] &&
          !rd_miss_bank[b] && !wr_miss_bank[b];
    end
  end

  // pending hits for the refresh engine
  logic [NUM_BANKS-1:0] hit_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_pending_q <= '0;
    end else begin
      hit_pending_q <= write_mode ? wr_hit_bank : rd_hit_bank;
    end
  end

  assign hit_pending_o = hit_pending_q;

  // stage 2, candidates masked by the commands on the slots
  logic [NUM_BANKS-1:0] cas_bank_block, act_bank_block;
  logic cas_allowed, act_allowed;

  logic [RDQ_DEPTH-1:0] rd_cas_cand, rd_act_cand, rd_just_issued;
  logic [WRQ_DEPTH-1:0] wr_cas_cand, wr_act_cand, wr_just_issued;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      logic present;
      bank = bank_of(rd_addr_i[i]);
      rd_just_issued[i] = prev_rd_q && (prev_rd_idx_q == RDQ_W'(i));
      present = rd_valid_i[i] && rd_ready_i[i] && !rd_just_issued[i];
      rd_cas_cand[i] = present && rd_cas_q[i] && rd_hit_i[i] && !cas_bank_block[bank] &&
          cas_allowed && !write_mode;
      rd_act_cand[i] = present && (act_write ? rd_act_alt_q[i] : rd_act_q[i]) &&
          !rd_hit_i[i] && !act_bank_block[bank] && act_allowed;
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      logic present;
      bank = bank_of(wr_addr_i[i]);
      wr_just_issued[i] = prev_wr_q && (prev_wr_idx_q == WRQ_W'(i));
      present = wr_valid_i[i] && wr_ready_i[i] && !wr_just_issued[i];
      wr_cas_cand[i] = present && wr_cas_q[i] && wr_hit_i[i] && !wr_cas_block_i[i] &&
          !cas_bank_block[bank] && cas_allowed && write_mode;
      wr_act_cand[i] = present && (act_write ? wr_act_q[i] : wr_act_alt_q[i]) &&
          !wr_hit_i[i] && !act_bank_block[bank] && act_allowed;
    end
  end

  // Urgent entries rank ahead of the others and the age matrix orders each group. The rank is
  // formed from registered state beside stage 2, so the pick waits on no reduction of the
  // candidates.
  logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_rank;
  logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_rank;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_rank[i] = rd_urgent_q[i] ? (rd_urgent_q & rd_older_i[i]) : (rd_urgent_q | rd_older_i[i]);
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_rank[i] = wr_urgent_q[i] ? (wr_urgent_q & wr_older_i[i]) : (wr_urgent_q | wr_older_i[i]);
    end
  end

  // stage 2, first picks
  logic rd_cas_valid, wr_cas_valid, rd_act_valid, wr_act_valid;
  logic [RDQ_DEPTH-1:0] rd_cas_onehot, rd_act_onehot;
  logic [WRQ_DEPTH-1:0] wr_cas_onehot, wr_act_onehot;
  logic [RDQ_W-1:0] rd_cas_idx;
  logic [WRQ_W-1:0] wr_cas_idx;
  // the activate goes out by address, so its index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RDQ_W-1:0] rd_act_idx;
  logic [WRQ_W-1:0] wr_act_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_cas_pick (
      .cand_i  (rd_cas_cand),
      .rank_i  (rd_rank),
      .valid_o (rd_cas_valid),
      .onehot_o(rd_cas_onehot),
      .idx_o   (rd_cas_idx)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_cas_pick (
      .cand_i  (wr_cas_cand),
      .rank_i  (wr_rank),
      .valid_o (wr_cas_valid),
      .onehot_o(wr_cas_onehot),
      .idx_o   (wr_cas_idx)
  );

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_act_pick (
      .cand_i  (rd_act_cand),
      .rank_i  (rd_rank),
      .valid_o (rd_act_valid),
      .onehot_o(rd_act_onehot),
      .idx_o   (rd_act_idx)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_act_pick (
      .cand_i  (wr_act_cand),
      .rank_i  (wr_rank),
      .valid_o (wr_act_valid),
      .onehot_o(wr_act_onehot),
      .idx_o   (wr_act_idx)
  );

  // picked addresses
  dram_addr_t rd_cas_addr, rd_act_addr, wr_cas_addr, wr_act_addr;
  rb_owner_t rd_cas_owner;

  always_comb begin
    rd_cas_addr  = '0;
    rd_act_addr  = '0;
    rd_cas_owner = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_cas_addr |= rd_cas_onehot[i] ? rd_addr_i[i] : '0;
      rd_act_addr |= rd_act_onehot[i] ? rd_addr_i[i] : '0;
      rd_cas_owner |= rd_cas_onehot[i] ? rd_owner_i[i] : '0;
    end
    wr_cas_addr = '0;
    wr_act_addr = '0;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_cas_addr |= wr_cas_onehot[i] ? wr_addr_i[i] : '0;
      wr_act_addr |= wr_act_onehot[i] ? wr_addr_i[i] : '0;
    end
  end

  // urgent activates of the other queue go ahead of ordinary ones of the current queue
  logic rd_act_urgent, wr_act_urgent;

  assign rd_act_urgent = (rd_act_cand & rd_urgent_q) != '0;
  assign wr_act_urgent = (wr_act_cand & wr_urgent_q) != '0;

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
      .wr_cas_valid_i  (wr_cas_valid),
      .wr_cas_addr_i   (wr_cas_addr),
      .wr_cas_idx_i    (wr_cas_idx),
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
      .act_bank_o      (slot_act_bank),
      .cas_bank_o      (slot_cas_bank),
      .conflict_pre_o  (conflict_pre)
  );

  // picks
  assign rd_pick_valid_o = cas_valid && !write_mode;
  assign rd_pick_idx_o   = rd_cas_idx;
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
      fresh_hit_q    <= 1'b0;
    end else begin
      pre_urgent_q   <= pre_urgent_d;
      pre_conflict_q <= pre_conflict_d;
      pre_close_q    <= pre_close_d;
      prev_rd_q      <= rd_pick_valid_o;
      prev_rd_idx_q  <= rd_pick_idx_o;
      prev_wr_q      <= wr_pick_valid_o;
      prev_wr_idx_q  <= wr_pick_idx_o;
      fresh_q        <= slot_act_bank | (fresh_q & ~slot_cas_bank & bank_open_i);
      fresh_hit_q    <= (fresh_q & (write_mode ? wr_hit_bank : rd_hit_bank)) != '0;
    end
  end

  // checks
  `YDM_ASSERT(one_pick_a, !(rd_pick_valid_o && wr_pick_valid_o))
  `YDM_ASSERT(
      rd_pick_ready_a,
      rd_pick_valid_o |-> (rd_valid_i[rd_pick_idx_o] && rd_ready_i[rd_pick_idx_o] && rd_hit_i[rd_pick_idx_o]))
  `YDM_ASSERT(
      wr_pick_ready_a,
      wr_pick_valid_o |-> (wr_valid_i[wr_pick_idx_o] && wr_ready_i[wr_pick_idx_o] && wr_hit_i[wr_pick_idx_o] && !wr_cas_block_i[wr_pick_idx_o]))
  `YDM_ASSERT(rd_pick_onehot_a, $onehot0(rd_cas_onehot))
  `YDM_ASSERT(wr_pick_onehot_a, $onehot0(wr_cas_onehot))
  `YDM_ASSERT(rd_act_onehot_a, $onehot0(rd_act_onehot))
  `YDM_ASSERT(wr_act_onehot_a, $onehot0(wr_act_onehot))
  `YDM_ASSERT(rd_pick_found_a, rd_cas_valid |-> (rd_cas_onehot != '0))
  `YDM_ASSERT(wr_pick_found_a, wr_cas_valid |-> (wr_cas_onehot != '0))
  `YDM_ASSERT(rd_act_found_a, rd_act_valid |-> (rd_act_onehot != '0))
  `YDM_ASSERT(wr_act_found_a, wr_act_valid |-> (wr_act_onehot != '0))
  `YDM_ASSERT(rd_urgent_first_a,
              ((rd_cas_cand & rd_urgent_q) != '0) |-> ((rd_cas_onehot & rd_urgent_q) != '0))
  `YDM_ASSERT(wr_urgent_first_a,
              ((wr_cas_cand & wr_urgent_q) != '0) |-> ((wr_cas_onehot & wr_urgent_q) != '0))

endmodule
