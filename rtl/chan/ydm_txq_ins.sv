`include "ydm_assert.svh"

module ydm_txq_ins
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    parameter int unsigned AGE_W = 12,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AGE_W-1:0] age_cap_i,
    input logic age_stop_i,
    input logic ecc_en_i,
    input logic ins_valid_i,
    input ins_req_t ins_i,
    input logic ins_fill_i,
    input logic [PIECE_BYTES-1:0] ins_need_i,
    output logic rdq_ok_o,
    output logic wrq_ok_o,
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_i,
    input slot_cmd_t [1:0] slot_i,
    input logic wr_pick_valid_i,
    input logic [WRQ_W-1:0] wr_pick_idx_i,
    input logic fwd_req_ready_i,
    output logic [AGE_W-1:0] now_o,

    // read queue
    input logic [RDQ_DEPTH-1:0] rd_valid_i,
    input logic [RDQ_DEPTH-1:0] rd_match_i,
    input logic [RDQ_DEPTH-1:0] rd_free_i,
    input logic [RDQ_W:0] rd_count_i,
    output logic rd_alloc_o,
    output logic [RDQ_W-1:0] rd_alloc_idx_o,
    output rb_owner_t rd_owner_o,
    output logic rd_fill_o,
    output logic [PIECE_BYTES-1:0] rd_need_o,
    output logic rd_hold_o,

    // write queue
    input logic [WRQ_DEPTH-1:0] wr_valid_i,
    input logic [WRQ_DEPTH-1:0] wr_match_i,
    input logic [WRQ_DEPTH-1:0] wr_cover_i,
    input logic [WRQ_DEPTH-1:0] wr_group_i,
    input logic [WRQ_DEPTH-1:0] wr_check_i,
    input logic [WRQ_DEPTH-1:0] wr_latest_i,
    input logic [WRQ_DEPTH-1:0] wr_pinned_i,
    input logic [WRQ_DEPTH-1:0] wr_pin_full_i,
    input logic [WRQ_DEPTH-1:0] wr_refuse_i,
    input logic [WRQ_DEPTH-1:0] wr_left_i,
    input logic [WRQ_DEPTH-1:0] wr_fill_i,
    input logic [WRQ_DEPTH-1:0] wr_partial_i,
    input logic [WRQ_DEPTH-1:0] wr_free_i,
    input logic [WRQ_W:0] wr_count_i,
    output logic wr_alloc_o,
    output logic [WRQ_W-1:0] wr_alloc_idx_o,
    output logic [RDQ_DEPTH-1:0] wr_war_o,
    output logic [WRQ_DEPTH-1:0] wr_waw_o,
    output logic [WRQ_DEPTH-1:0] wr_group_o,
    output logic [WRQ_DEPTH-1:0] wr_keep_o,
    output logic wr_merge_o,
    output logic wr_pin_o,
    output logic [WRQ_W-1:0] latest_idx_o,
    output logic [WRQ_DEPTH-1:0] wr_cas_block_o,

    // fields of the new entry
    output dram_addr_t new_addr_o,
    output logic [PIECE_BYTES-1:0] new_mask_o,
    output logic [SEQ_W-1:0] new_seq_o,
    output logic [SEQ_W-1:0] new_rd_seq_o,
    output logic new_fill_o,
    output logic new_hit_o,
    output logic [AGE_W-1:0] new_deadline_o,
    output logic new_urgent_o,

    // ecc cache lookup of a read, and its line through the insertion window
    output ecc_group_t ecc_group_o,
    input logic ecc_hit_i,
    input logic [ECC_LINE_W-1:0] ecc_line_i,
    input ecc_alloc_t ecc_alloc_i,
    input ecc_alloc_t ecc_prev_i,
    output logic new_checked_o,
    output logic [ECC_LINE_W-1:0] new_ecc_line_o,

    // write data buffer
    output logic ins_s1_valid_o,
    output logic [PORT_W-1:0] ins_s1_port_o,
    output logic wb_we_o,
    output logic [WRQ_W-1:0] wb_slot_o,
    output logic fwd_req_valid_o,
    output logic [WRQ_W-1:0] fwd_req_slot_o,
    output rb_owner_t fwd_req_owner_o,
    output logic [ECC_WORDS-1:0] fwd_req_need_o
);

  // stage 1 results, registered for stage 2
  logic s2_valid_q;
  // qos is for the arbiter only
  /* verilator lint_off UNUSEDSIGNAL */
  ins_req_t s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WRQ_DEPTH-1:0] s2_wr_match_q;
  logic [WRQ_DEPTH-1:0] s2_wr_cover_q;
  logic [WRQ_DEPTH-1:0] s2_wr_group_q;
  logic s2_ahead_group_q;
  logic [RDQ_DEPTH-1:0] s2_rd_match_q;
  logic s2_ahead_same_q;
  logic s2_ahead_cover_q;
  logic s2_hit_q;
  logic s2_ecc_hit_q;
  logic s2_fill_q;
  logic [PIECE_BYTES-1:0] s2_need_q;
  logic [ECC_LINE_W-1:0] s2_ecc_line_q;

  // what stage 2 did in the previous cycle
  logic prev_rd_alloc_q;
  logic [RDQ_W-1:0] prev_rd_idx_q;
  logic prev_wr_alloc_q;
  logic prev_wr_merge_q;
  logic [WRQ_W-1:0] prev_wr_idx_q;

  logic [SEQ_W-1:0] seq_q;
  logic [AGE_W-1:0] now_q;

  // stage 1
  logic s1_rd;
  logic s1_wr;
  logic [BANK_W-1:0] s1_bank;
  logic [0:0] s1_open_hit;
  logic [0:0] s1_hit;
  logic ahead_same;
  logic ahead_cover;
  logic ahead_group;

  // A write that writes a word in part also makes a fill read of the bytes it leaves in
  // those words, which is compared like a read with those bytes as its need.
  logic s1_fill;

  assign s1_rd = ins_valid_i && !ins_i.is_write;
  assign s1_fill = ins_valid_i && ins_fill_i;
  assign s1_wr = ins_valid_i && ins_i.is_write;
  assign s1_bank = bank_of(ins_i.addr);
  assign s1_open_hit[0] = bank_open_i[s1_bank] && (bank_row_i[s1_bank] == ins_i.addr.row);
  assign ahead_same = s2_valid_q && (s2_q.addr == ins_i.addr);
  assign ahead_cover = (ins_need_i & ~s2_q.mask) == '0;
  assign ahead_group = ecc_en_i && s2_valid_q && (ecc_group_of(s2_q.addr) == ecc_group_of(ins_i.addr));

  // Writes that a piece can pin or merge into, for the stage 1 block and the stage 2 check
  // alike. Each term that closes a write stays set until the write leaves, so a write open in
  // stage 2 was open in stage 1. A fill ends while its write is queued, so fill-pending is
  // no part of this and only turns a forward away in stage 2.
  logic [WRQ_DEPTH-1:0] pin_open;
  logic [WRQ_DEPTH-1:0] merge_open;
  logic [WRQ_DEPTH-1:0] s1_open;

  assign pin_open = ~wr_refuse_i & ~wr_left_i;
  assign merge_open = pin_open & ~wr_check_i & ~wr_partial_i;
  assign s1_open = (s1_rd || s1_fill) ? pin_open : merge_open;

  ydm_txq_rowhit #(
      .DEPTH(1)
  ) u_s1_rowhit (
      .addr_i(ins_i.addr),
      .hit_i (s1_open_hit),
      .slot_i(slot_i),
      .hit_o (s1_hit)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
      s2_wr_match_q <= '0;
      s2_wr_cover_q <= '0;
      s2_wr_group_q <= '0;
      s2_ahead_group_q <= 1'b0;
      s2_rd_match_q <= '0;
      s2_ahead_same_q <= 1'b0;
      s2_ahead_cover_q <= 1'b0;
      s2_hit_q <= 1'b0;
      s2_ecc_hit_q <= 1'b0;
      s2_ecc_line_q <= '0;
      s2_fill_q <= 1'b0;
      s2_need_q <= '0;
    end else begin
      s2_valid_q <= ins_valid_i;
      if (ins_valid_i) begin
        s2_q <= ins_i;
        s2_wr_match_q <= wr_match_i;
        s2_wr_cover_q <= wr_cover_i;
        s2_wr_group_q <= wr_group_i;
        s2_ahead_group_q <= ahead_group;
        s2_rd_match_q <= rd_match_i;
        s2_ahead_same_q <= ahead_same;
        s2_ahead_cover_q <= ahead_cover;
        s2_hit_q <= s1_hit[0];
        s2_ecc_hit_q <= ecc_en_i && (s1_rd || s1_fill) && ecc_hit_i;
        s2_fill_q <= s1_fill;
        s2_need_q <= ins_need_i;
        s2_ecc_line_q <= ecc_en_i ? ecc_line_i : '0;
      end
    end
  end

  // the cache tags are compared beside the queue cams
  assign ecc_group_o = ecc_group_of(ins_i.addr);

  assign ins_s1_valid_o = s1_wr;
  assign ins_s1_port_o  = ins_i.port;

  // Stage 2 decides from registered state only. A new entry can name a read or write that
  // is picked in the same cycle, and the queues drop that dependency one cycle later from
  // their registered pick. A slot freed by a pick is not handed out in the next cycle, so
  // the stale bit never names a new entry.
  logic s2_rd;
  logic s2_wr;
  logic [WRQ_DEPTH-1:0] wr_pick_onehot;
  logic [RDQ_DEPTH-1:0] rd_ahead;
  logic [WRQ_DEPTH-1:0] wr_ahead;
  logic [WRQ_DEPTH-1:0] wr_ahead_group;
  logic [RDQ_DEPTH-1:0] rd_match;
  logic [WRQ_DEPTH-1:0] latest;
  logic [WRQ_W-1:0] latest_idx;
  logic has_latest;
  logic refused;
  logic covered;
  logic full_mask;
  logic merge_ok;
  logic fwd_ok;
  logic merge;
  logic fwd;
  logic [RDQ_W-1:0] rd_free_idx;
  logic [WRQ_W-1:0] wr_free_idx;

  logic s2_fill;
  logic s2_reader;
  logic [WRQ_DEPTH-1:0] s2_open;

  assign s2_rd = s2_valid_q && !s2_q.is_write;
  assign s2_fill = s2_valid_q && s2_fill_q;
  assign s2_reader = s2_rd || s2_fill;
  assign s2_wr = s2_valid_q && s2_q.is_write;
  assign s2_open = s2_reader ? pin_open : merge_open;

  for (genvar read = 0; read < RDQ_DEPTH; read++) begin : g_rd_decode
    assign rd_ahead[read] = s2_ahead_same_q && prev_rd_alloc_q && (prev_rd_idx_q == RDQ_W'(read));
  end

  for (genvar write = 0; write < WRQ_DEPTH; write++) begin : g_wr_decode
    assign wr_pick_onehot[write] = wr_pick_valid_i && (wr_pick_idx_i == WRQ_W'(write));
    assign wr_ahead[write] = s2_ahead_same_q && prev_wr_alloc_q && (prev_wr_idx_q == WRQ_W'(write));
    assign wr_ahead_group[write] = s2_ahead_group_q && prev_wr_alloc_q
        && (prev_wr_idx_q == WRQ_W'(write));
  end

  // the piece ahead may have made a new entry to the same address
  assign rd_match = (s2_rd_match_q | rd_ahead) & rd_valid_i;
  assign latest = (s2_wr_match_q | wr_ahead) & wr_valid_i & wr_latest_i;
  assign has_latest = |latest;

  always_comb begin
    latest_idx = '0;
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      if (latest[write]) begin
        latest_idx |= WRQ_W'(write);
      end
    end
  end

  // a write ahead to the same address now holds the latest bytes
  assign covered = (s2_ahead_same_q && (prev_wr_alloc_q || prev_wr_merge_q)) ? s2_ahead_cover_q
      : |(latest & s2_wr_cover_q);
  assign full_mask = &s2_q.mask;

  // Stage 1 blocked the pick of this cycle for every write that stage 2 can pin or merge
  // into, so a target outside that block takes neither and the piece is queued instead.
  logic [WRQ_DEPTH-1:0] block_ahead_q;

  assign refused = |(latest & ~(s2_open & block_ahead_q));
  assign merge_ok = s2_wr && has_latest && full_mask && !(|(latest & wr_pinned_i)) && !(|rd_match)
      && !refused;
  assign fwd_ok = s2_reader && has_latest && covered && !(|(latest & (wr_pin_full_i | wr_fill_i)))
      && fwd_req_ready_i
      && !refused;

  // A scheduler that registers ready vectors still sees last cycle's pin target as ready, so
  // that write stays blocked one more cycle. A merge target may issue, its data is written.
  logic [WRQ_DEPTH-1:0] pinned_prev_q;

  assign wr_cas_block_o = block_ahead_q | pinned_prev_q;

  assign merge = merge_ok;
  assign fwd = fwd_ok;

  // free entries
  always_comb begin
    rd_free_idx = '0;
    for (int read = RDQ_DEPTH - 1; read >= 0; read--) begin
      if (rd_free_i[read]) begin
        rd_free_idx = RDQ_W'(read);
      end
    end
    wr_free_idx = '0;
    for (int write = WRQ_DEPTH - 1; write >= 0; write--) begin
      if (wr_free_i[write]) begin
        wr_free_idx = WRQ_W'(write);
      end
    end
  end

  // decision
  // A fill's owner names the reserve line and, in the tag, its write's slot, so that its data
  // goes to the merge step.
  rb_owner_t fill_owner;

  assign fill_owner = '{port: s2_q.port, ptag: PTAG_W'(wr_free_idx), line: s2_q.line};
  assign rd_alloc_o = s2_reader && !fwd;
  assign rd_fill_o = s2_fill;
  assign rd_need_o = s2_need_q;
  assign rd_alloc_idx_o = rd_free_idx;
  assign rd_owner_o = s2_fill ? fill_owner : '{port: s2_q.port, ptag: s2_q.ptag, line: s2_q.line};
  assign rd_hold_o = has_latest;

  assign wr_alloc_o = s2_wr && !merge;
  assign wr_alloc_idx_o = wr_free_idx;
  assign wr_war_o = rd_match;
  assign wr_waw_o = latest;
  assign wr_group_o = s2_wr ? ((s2_wr_group_q | wr_ahead_group) & wr_valid_i) : '0;

  // a write that a read pins or holds in this cycle stays out of this cycle's check WR
  assign wr_keep_o = s2_reader ? latest : '0;
  assign wr_merge_o = s2_wr && merge;
  assign wr_pin_o = fwd;
  assign latest_idx_o = latest_idx;

  assign wb_we_o = s2_wr;
  assign wb_slot_o = merge ? latest_idx : wr_free_idx;
  assign fwd_req_valid_o = fwd;
  assign fwd_req_slot_o = latest_idx;
  assign fwd_req_owner_o = rd_owner_o;

  for (genvar word = 0; word < ECC_WORDS; word++) begin : g_fwd_need
    assign fwd_req_need_o[word] = |s2_need_q[word*(PIECE_BYTES/ECC_WORDS)+:PIECE_BYTES/ECC_WORDS];
  end

  // Block for the next cycle, from the piece in stage 1. Its latest write then is the slot
  // that stage 2 writes now if that piece is a write to the same address, and otherwise the
  // latest write that matches now, if it is open to the piece.
  logic [WRQ_DEPTH-1:0] ahead_slot;
  logic [WRQ_DEPTH-1:0] block_target;
  logic block_cover;
  logic block_take;
  logic [WRQ_DEPTH-1:0] block_ahead_d;

  for (genvar write = 0; write < WRQ_DEPTH; write++) begin : g_ahead_slot
    assign ahead_slot[write] = wb_slot_o == WRQ_W'(write);
  end

  assign block_target = (ahead_same && s2_wr) ? ahead_slot : (wr_match_i & wr_latest_i & s1_open);
  assign block_cover = (ahead_same && s2_wr) ? ahead_cover : |(block_target & wr_cover_i);
  assign block_take = (s1_wr && (&ins_i.mask)) || ((s1_rd || s1_fill) && block_cover);
  assign block_ahead_d = block_take ? block_target : '0;

  // new entry fields
  logic [0:0] s2_hit;
  logic [0:0] new_hit;

  assign s2_hit[0] = s2_hit_q;

  ydm_txq_rowhit #(
      .DEPTH(1)
  ) u_s2_rowhit (
      .addr_i(s2_q.addr),
      .hit_i (s2_hit),
      .slot_i(slot_i),
      .hit_o (new_hit)
  );

  assign new_addr_o = s2_q.addr;
  assign new_mask_o = s2_q.mask;
  // the fill takes the first of two sequence numbers and its write the second
  assign new_rd_seq_o = seq_q;
  assign new_seq_o = seq_q + SEQ_W'(s2_fill);
  assign new_fill_o = s2_fill;
  assign new_hit_o = new_hit[0];
  assign new_deadline_o = now_q + age_cap_i;
  assign new_urgent_o = age_cap_i == '0;
  assign now_o = now_q;

  // A check rd on the slots in this cycle or the last one retagged a line after the stage 1
  // compare, so the lookup is brought up to date before the entry is written.
  logic ecc_window_hit;
  logic [ECC_LINE_W-1:0] ecc_window_line;

  ydm_ecc_cache_window u_ecc_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .group_i     (ecc_group_of(s2_q.addr)),
      .hit_i       (s2_ecc_hit_q),
      .line_i      (s2_ecc_line_q),
      .alloc_prev_i(ecc_prev_i),
      .alloc_i     (ecc_alloc_i),
      .hit_o       (ecc_window_hit),
      .line_o      (ecc_window_line)
  );

  assign new_checked_o = ecc_en_i && s2_reader && ecc_window_hit;
  assign new_ecc_line_o = new_checked_o ? ecc_window_line : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pinned_prev_q <= '0;
      block_ahead_q <= '0;
      prev_rd_alloc_q <= 1'b0;
      prev_rd_idx_q <= '0;
      prev_wr_alloc_q <= 1'b0;
      prev_wr_merge_q <= 1'b0;
      prev_wr_idx_q <= '0;
      seq_q <= '0;
      now_q <= '0;
    end else begin
      pinned_prev_q <= fwd ? latest : '0;
      block_ahead_q <= block_ahead_d;
      prev_rd_alloc_q <= rd_alloc_o;
      prev_rd_idx_q <= rd_alloc_idx_o;
      prev_wr_alloc_q <= wr_alloc_o;
      prev_wr_merge_q <= wr_merge_o;
      prev_wr_idx_q <= wr_alloc_idx_o;
      if (!age_stop_i) begin
        now_q <= now_q + 1'b1;
      end
      if (s2_valid_q) begin
        seq_q <= seq_q + 1'b1 + SEQ_W'(s2_fill);
      end
    end
  end

  // Room for a grant in this cycle: entries plus the pieces in both stages. A piece
  // that merges or forwards hands its place back once stage 2 has decided.
  logic [RDQ_W+1:0] rd_claim;
  logic [WRQ_W+1:0] wr_claim;

  assign rd_claim = (RDQ_W + 2)'(rd_count_i) + (RDQ_W + 2)'(s1_rd || s1_fill) +
      (RDQ_W + 2)'(s2_reader);
  assign wr_claim = (WRQ_W + 2)'(wr_count_i) + (WRQ_W + 2)'(s1_wr) + (WRQ_W + 2)'(s2_wr);
  assign rdq_ok_o = rd_claim < (RDQ_W + 2)'(RDQ_DEPTH);
  assign wrq_ok_o = wr_claim < (WRQ_W + 2)'(WRQ_DEPTH);

  // checks
  logic target_open;

  assign target_open = s2_valid_q && (|(latest & s2_open)) && (s2_reader ? covered : full_mask);

  logic wr_picked_q;
  logic [WRQ_W-1:0] wr_picked_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_picked_q <= 1'b0;
      wr_picked_idx_q <= '0;
    end else begin
      wr_picked_q <= wr_pick_valid_i;
      wr_picked_idx_q <= wr_pick_idx_i;
    end
  end

  `YDM_ASSERT(latest_onehot_a, $onehot0(latest))
  `YDM_ASSERT(rd_room_a, !rd_alloc_o || (|rd_free_i))
  `YDM_ASSERT(wr_room_a, !wr_alloc_o || (|wr_free_i))
  `YDM_ASSERT(block_honoured_a, !(|(wr_cas_block_o & wr_pick_onehot)))
  `YDM_ASSERT(target_blocked_a, !(merge || fwd) || ((latest & ~wr_cas_block_o) == '0))
  `YDM_ASSERT(block_ahead_a, !target_open || ((latest & ~block_ahead_q) == '0))
  `YDM_ASSERT(block_ahead_onehot_a, $onehot0(block_ahead_q))
  `YDM_ASSERT(wb_slot_not_read_a, !(wb_we_o && wr_picked_q && (wb_slot_o == wr_picked_idx_q)))
  `YDM_ASSERT(merge_not_picked_a, !wr_merge_o || (!(|(latest & wr_pick_onehot))))
  `YDM_ASSERT(rd_grant_room_a,
              !(s1_rd || s1_fill) ||
              ((rd_count_i + (RDQ_W + 1)'(s2_reader)) < (RDQ_W + 1)'(RDQ_DEPTH)))
  `YDM_ASSERT(wr_grant_room_a,
              !s1_wr || ((wr_count_i + (WRQ_W + 1)'(s2_wr)) < (WRQ_W + 1)'(WRQ_DEPTH)))
  `YDM_ASSERT(fill_with_ecc_a, s1_fill |-> ecc_en_i && s1_wr)
  `YDM_ASSERT(fill_write_entry_a, s2_fill |-> wr_alloc_o && !wr_merge_o)
  `YDM_ASSERT_KNOWN(s2_valid_known_a, s2_valid_q)

endmodule
