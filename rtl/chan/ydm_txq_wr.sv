`include "ydm_assert.svh"

module ydm_txq_wr
  import ydm_pkg::*;
#(
    parameter int unsigned DEPTH = 48,
    parameter int unsigned RD_DEPTH = 64,
    parameter int unsigned AGE_W = 12,
    parameter int unsigned PIN_W = RB_IDX_W + 1,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned RD_IDX_W = $clog2(RD_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AGE_W-1:0] now_i,
    input slot_cmd_t [1:0] slot_i,
    input logic ecc_en_i,
    input logic ecc_wr_ready_i,
    input logic [DEPTH-1:0] urgent_i,

    // insertion stage 1 compare
    input dram_addr_t cam_addr_i,
    input logic [PIECE_BYTES-1:0] cam_need_i,
    output logic [DEPTH-1:0] match_o,
    output logic [DEPTH-1:0] cover_o,
    output logic [DEPTH-1:0] group_o,

    // insertion stage 2 write
    input logic alloc_i,
    input logic [IDX_W-1:0] alloc_idx_i,
    input dram_addr_t alloc_addr_i,
    input logic [PIECE_BYTES-1:0] alloc_mask_i,
    input logic [SEQ_W-1:0] alloc_seq_i,
    input logic alloc_hit_i,
    input logic [RD_DEPTH-1:0] alloc_war_i,
    input logic [DEPTH-1:0] alloc_waw_i,
    input logic [AGE_W-1:0] alloc_deadline_i,
    input logic alloc_urgent_i,
    input logic [DEPTH-1:0] alloc_group_i,
    input logic alloc_fill_i,
    input logic fill_done_i,
    input logic [IDX_W-1:0] fill_done_idx_i,
    input logic merge_i,
    input logic [IDX_W-1:0] merge_idx_i,
    input logic pin_i,
    input logic [IDX_W-1:0] pin_idx_i,
    input logic unpin_i,
    input logic [IDX_W-1:0] unpin_idx_i,

    // picks
    input logic rd_pick_valid_i,
    input logic [RD_IDX_W-1:0] rd_pick_idx_i,
    input logic pick_valid_i,
    input logic [IDX_W-1:0] pick_idx_i,
    input logic [DEPTH-1:0] keep_i,

    // entry state
    output logic [DEPTH-1:0] valid_o,
    output logic [DEPTH-1:0] ready_o,
    output logic [DEPTH-1:0] hit_o,
    output dram_addr_t [DEPTH-1:0] addr_o,
    output logic [DEPTH-1:0][SEQ_W-1:0] seq_o,
    output logic [DEPTH-1:0][DEPTH-1:0] older_o,
    output logic [IDX_W:0] count_o,
    output logic [DEPTH-1:0] latest_o,
    output logic [DEPTH-1:0] pinned_o,
    output logic [DEPTH-1:0] pin_full_o,
    output logic [DEPTH-1:0] free_o,
    output logic [DEPTH-1:0][RD_DEPTH-1:0] war_o,
    output logic [DEPTH-1:0][DEPTH-1:0] waw_o,
    output logic [DEPTH-1:0] age_urgent_o,
    output logic [DEPTH-1:0] check_o,
    output logic [DEPTH-1:0] fill_o,
    output logic [DEPTH-1:0] partial_o,
    output logic [DEPTH-1:0] gather_o,
    output logic [DEPTH-1:0] left_o
);

  // the testbench reads these four arrays by name
  logic [DEPTH-1:0] wr_valid_q;
  dram_addr_t [DEPTH-1:0] wr_addr_q;
  logic [DEPTH-1:0][PIECE_BYTES-1:0] wr_mask_q;
  logic [DEPTH-1:0][SEQ_W-1:0] wr_seq_q;

  logic [DEPTH-1:0] wr_hit_q;
  logic [DEPTH-1:0] wr_latest_q;
  logic [DEPTH-1:0][RD_DEPTH-1:0] wr_war_q;
  logic [DEPTH-1:0][DEPTH-1:0] wr_waw_q;
  logic [DEPTH-1:0][PIN_W-1:0] wr_pins_q;
  logic [DEPTH-1:0][AGE_W-1:0] wr_deadline_q;
  logic [DEPTH-1:0] wr_age_urgent_q;
  logic [DEPTH-1:0] wr_picked_q;
  logic [IDX_W:0] wr_count_q;

  // inline ecc state, all zero with ecc off
  logic [DEPTH-1:0] wr_sent_q;
  logic [DEPTH-1:0] wr_fill_q;
  logic [DEPTH-1:0] wr_partial_q;
  logic [DEPTH-1:0][DEPTH-1:0] wr_group_q;
  logic [DEPTH-1:0] wr_wait_q;
  logic [DEPTH-1:0] wr_left_q;
  logic [DEPTH-1:0] gather_rest_q;
  logic [DEPTH-1:0] kept;
  logic [DEPTH-1:0] last_unpin;
  logic release_kept;

  logic [DEPTH-1:0] alloc_onehot;
  logic [DEPTH-1:0] merge_onehot;
  logic [DEPTH-1:0] pin_onehot;
  logic [DEPTH-1:0] unpin_onehot;
  logic [DEPTH-1:0] pick_hit;
  logic [DEPTH-1:0] pick_onehot;
  logic [RD_DEPTH-1:0] rd_pick_onehot;
  logic rd_picked_q;
  logic [RD_IDX_W-1:0] rd_picked_idx_q;
  logic [RD_DEPTH-1:0] rd_picked_onehot;
  logic [DEPTH-1:0] chained;
  logic [DEPTH-1:0] hit_next;
  logic [DEPTH-1:0] oldest;
  logic [DEPTH-1:0] fill_done_onehot;
  logic [DEPTH-1:0] base_ready;
  logic [DEPTH-1:0] hit_check;
  logic [DEPTH-1:0] pick_check;
  logic [DEPTH-1:0] pick_data;
  logic [DEPTH-1:0] gather_members;
  logic [DEPTH-1:0] gather_hit;
  logic [DEPTH-1:0] gather;
  logic [DEPTH-1:0] left_out;
  logic [DEPTH-1:0] data_ready;
  logic [DEPTH-1:0] wait_d;
  logic check_pick;
  logic pick_free;
  logic [DEPTH-1:0] pick_free_onehot;

  // decode
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_decode
    assign alloc_onehot[entry] = alloc_i && (alloc_idx_i == IDX_W'(entry));
    assign merge_onehot[entry] = merge_i && (merge_idx_i == IDX_W'(entry));
    assign pin_onehot[entry] = pin_i && (pin_idx_i == IDX_W'(entry));
    assign unpin_onehot[entry] = unpin_i && (unpin_idx_i == IDX_W'(entry));
    assign pick_hit[entry] = pick_idx_i == IDX_W'(entry);
    assign pick_onehot[entry] = pick_valid_i && pick_hit[entry];
    assign chained[entry] = |wr_waw_q[entry];
    assign fill_done_onehot[entry] = fill_done_i && (fill_done_idx_i == IDX_W'(entry));
    assign match_o[entry] = wr_valid_q[entry] && (wr_addr_q[entry] == cam_addr_i);
    assign cover_o[entry] = (cam_need_i & ~wr_mask_q[entry]) == '0;
    assign group_o[entry] = ecc_en_i && wr_valid_q[entry]
        && (ecc_group_of(wr_addr_q[entry]) == ecc_group_of(cam_addr_i));
  end

  // A picked write with ECC on issues its data WR first and stays queued. Its next pick is the
  // check WR, which frees every check-pending write of its group that insertion leaves alone.
  // A carried write that forwards still copy from keeps its slot until the last copy ends.
  // The pick's valid comes late from the issue stage and its index early, so the gather and
  // the freed slot are formed from the index and qualified by the valid last.
  assign pick_data  = ecc_en_i ? (pick_onehot & ~wr_sent_q) : '0;
  assign hit_check  = pick_hit & wr_sent_q;
  assign pick_check = pick_valid_i ? hit_check : '0;
  assign check_pick = |hit_check;
  assign pick_free  = pick_valid_i && (check_pick || !ecc_en_i);

  // Chains on the other writes of a check WR clear a cycle later from the registered gather,
  // which keeps the group matrix off the path from the pick to every chain bit.
  assign pick_free_onehot = ecc_en_i ? pick_check : pick_onehot;

  always_comb begin
    gather_members = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      gather_members |= hit_check[entry] ? wr_group_q[entry] : '0;
    end
  end

  assign gather_hit = ecc_en_i ? (hit_check | (gather_members & wr_valid_q & wr_sent_q & ~keep_i))
      : pick_hit;
  assign gather = pick_valid_i ? gather_hit : '0;

  // A write that a read in insertion keeps out of a check WR is marked. A marked write takes
  // no new pin and is not kept out again, so the next check WR of its group carries it, and a
  // read held on it in that cycle is released a cycle later from the registered gather.
  assign left_out = gather_members & wr_valid_q & wr_sent_q & keep_i & ~hit_check;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_kept
    assign kept[entry] = !wr_valid_q[entry] && pinned_o[entry];
    assign last_unpin[entry] = unpin_onehot[entry] && !pin_onehot[entry]
        && (wr_pins_q[entry] == PIN_W'(1));
  end
  assign release_kept = (kept & last_unpin) != '0;

  for (genvar read = 0; read < RD_DEPTH; read++) begin : g_rd_decode
    assign rd_pick_onehot[read]   = rd_pick_valid_i && (rd_pick_idx_i == RD_IDX_W'(read));
    assign rd_picked_onehot[read] = rd_picked_q && (rd_picked_idx_q == RD_IDX_W'(read));
  end

  // row hits follow the issued slots
  ydm_txq_rowhit #(
      .DEPTH(DEPTH)
  ) u_rowhit (
      .addr_i(wr_addr_q),
      .hit_i (wr_hit_q),
      .slot_i(slot_i),
      .hit_o (hit_next)
  );

  // entries
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_valid_q[entry] <= 1'b0;
        wr_addr_q[entry] <= '0;
        wr_mask_q[entry] <= '0;
        wr_seq_q[entry] <= '0;
        wr_hit_q[entry] <= 1'b0;
        wr_latest_q[entry] <= 1'b0;
        wr_war_q[entry] <= '0;
        wr_waw_q[entry] <= '0;
        wr_deadline_q[entry] <= '0;
        wr_age_urgent_q[entry] <= 1'b0;
      end else if (alloc_onehot[entry]) begin
        wr_valid_q[entry] <= 1'b1;
        wr_addr_q[entry] <= alloc_addr_i;
        wr_mask_q[entry] <= alloc_mask_i;
        wr_seq_q[entry] <= alloc_seq_i;
        wr_hit_q[entry] <= alloc_hit_i;
        wr_latest_q[entry] <= 1'b1;
        wr_war_q[entry] <= alloc_war_i;
        wr_waw_q[entry] <= alloc_waw_i;
        wr_deadline_q[entry] <= alloc_deadline_i;
        wr_age_urgent_q[entry] <= alloc_urgent_i;
      end else begin
        if (gather[entry]) begin
          wr_valid_q[entry]  <= 1'b0;
          wr_latest_q[entry] <= 1'b0;
        end else if (alloc_i && alloc_waw_i[entry]) begin
          wr_latest_q[entry] <= 1'b0;
        end
        if (merge_onehot[entry]) begin
          wr_mask_q[entry] <= alloc_mask_i;
        end
        wr_hit_q[entry] <= hit_next[entry];
        wr_war_q[entry] <= wr_war_q[entry] & ~rd_pick_onehot & ~rd_picked_onehot;
        wr_waw_q[entry] <= wr_waw_q[entry] & ~pick_free_onehot & ~wr_picked_q;
        if (wr_valid_q[entry] && (now_i == wr_deadline_q[entry])) begin
          wr_age_urgent_q[entry] <= 1'b1;
        end
      end
    end

    // check-pending, left-out and fill-pending bits, and the partial mark, which outlasts the
    // fill because a write that writes a word in part never takes a merge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_sent_q[entry] <= 1'b0;
        wr_left_q[entry] <= 1'b0;
        wr_fill_q[entry] <= 1'b0;
        wr_partial_q[entry] <= 1'b0;
      end else if (alloc_onehot[entry]) begin
        wr_sent_q[entry] <= 1'b0;
        wr_left_q[entry] <= 1'b0;
        wr_fill_q[entry] <= alloc_fill_i;
        wr_partial_q[entry] <= alloc_fill_i;
      end else begin
        if (gather[entry]) begin
          wr_sent_q[entry] <= 1'b0;
          wr_left_q[entry] <= 1'b0;
        end else if (pick_data[entry]) begin
          wr_sent_q[entry] <= 1'b1;
        end else if (pick_valid_i && left_out[entry]) begin
          wr_left_q[entry] <= 1'b1;
        end
        if (fill_done_onehot[entry]) begin
          wr_fill_q[entry] <= 1'b0;
        end
      end
    end

    // A new entry takes its row and its column of the group matrix, so a freed entry leaves
    // no stale bit behind once its slot is used again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_group_q[entry] <= '0;
      end else if (alloc_onehot[entry]) begin
        wr_group_q[entry] <= alloc_group_i;
      end else if (alloc_i) begin
        wr_group_q[entry][alloc_idx_i] <= alloc_group_i[entry];
      end
    end

    // several forwards can be pending on one write
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_pins_q[entry] <= '0;
      end else if (pin_onehot[entry] && !unpin_onehot[entry]) begin
        wr_pins_q[entry] <= wr_pins_q[entry] + 1'b1;
      end else if (!pin_onehot[entry] && unpin_onehot[entry]) begin
        wr_pins_q[entry] <= wr_pins_q[entry] - 1'b1;
      end
    end
  end

  // A slot freed by a pick is read out in the next cycle, so it is not handed out before
  // then. The last picks also clear the dependencies of an entry allocated in their cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_picked_q <= '0;
      rd_picked_q <= 1'b0;
      rd_picked_idx_q <= '0;
    end else begin
      wr_picked_q <= gather;
      rd_picked_q <= rd_pick_valid_i;
      rd_picked_idx_q <= rd_pick_idx_i;
    end
  end

  // The other entries that a check WR frees leave the count one cycle late, which only delays
  // the room they give back.
  logic [IDX_W:0] gather_rest_count;

  always_comb begin
    gather_rest_count = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      gather_rest_count += (IDX_W + 1)'(gather_rest_q[entry]);
    end
  end

  // The next count is formed with and without the pick, which arrives late from the scheduler,
  // so the pick only selects between the two.
  logic [IDX_W:0] count_keep;
  logic [IDX_W:0] count_less;

  assign count_keep = wr_count_q + (IDX_W + 1)'(alloc_i) - gather_rest_count
      - (IDX_W + 1)'(release_kept);
  assign count_less = count_keep - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
      gather_rest_q <= '0;
    end else begin
      gather_rest_q <= pick_valid_i ? (gather_hit & ~pick_hit & ~(pinned_o & ~last_unpin)) : '0;
      wr_count_q <= pick_free ? count_less : count_keep;
    end
  end

  // Wait rule of the check WR, registered off the pick path. A check-pending write waits while
  // a write of its group can still issue its data WR, unless a write it would carry is urgent.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      data_ready[entry] = base_ready[entry] && !wr_sent_q[entry] && !wr_fill_q[entry];
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      wait_d[entry] = ecc_en_i && ((wr_group_q[entry] & data_ready) != '0) && !urgent_i[entry]
          && ((wr_group_q[entry] & wr_valid_q & wr_sent_q & urgent_i) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q <= '0;
    end else begin
      wr_wait_q <= wait_d;
    end
  end

  // age order
  ydm_age_matrix #(
      .DEPTH(DEPTH)
  ) u_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc_i),
      .alloc_idx_i(alloc_idx_i),
      .req_i      (wr_valid_q),
      .oldest_o   (oldest),
      .older_o    (older_o)
  );

  // outputs
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_out
    assign pinned_o[entry] = wr_pins_q[entry] != '0;
    assign pin_full_o[entry] = &wr_pins_q[entry];
    assign base_ready[entry] = wr_valid_q[entry] && (wr_war_q[entry] == '0) && !chained[entry]
        && !pinned_o[entry];
    assign ready_o[entry] = base_ready[entry] && !wr_fill_q[entry]
        && !(wr_sent_q[entry] && (wr_wait_q[entry] || !ecc_wr_ready_i));
  end

  assign valid_o = wr_valid_q;
  assign hit_o = wr_valid_q & wr_hit_q;
  assign addr_o = wr_addr_q;
  assign seq_o = wr_seq_q;
  assign count_o = wr_count_q;
  assign latest_o = wr_latest_q;
  assign free_o = ~wr_valid_q & ~wr_picked_q & ~pinned_o;
  assign war_o = wr_war_q;
  assign waw_o = wr_waw_q;
  assign age_urgent_o = wr_valid_q & wr_age_urgent_q;
  assign check_o = wr_valid_q & wr_sent_q;
  assign fill_o = wr_valid_q & wr_fill_q;
  assign partial_o = wr_valid_q & wr_partial_q;
  assign gather_o = wr_picked_q;
  assign left_o = wr_left_q;

  // checks
`ifdef YDM_ASSERT_ON
  logic [DEPTH-1:0] latest_twice;
  logic [DEPTH-1:0] chain_bad;
  logic [DEPTH-1:0] chained_stale;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_stale
    assign chained_stale[entry] = |(wr_waw_q[entry] & wr_picked_q);
  end

  logic [DEPTH-1:0][DEPTH-1:0] group_transposed;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int other = 0; other < DEPTH; other++) begin
        group_transposed[entry][other] = wr_group_q[other][entry];
      end
    end
  end

  always_comb begin
    latest_twice = '0;
    chain_bad = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int other = 0; other < DEPTH; other++) begin
        if (other != entry && wr_valid_q[entry] && wr_valid_q[other] && wr_latest_q[entry]
            && wr_latest_q[other] && wr_addr_q[entry] == wr_addr_q[other]) begin
          latest_twice[entry] = 1'b1;
        end
        if (wr_valid_q[entry] && wr_waw_q[entry][other] && (other == entry
            || !(wr_valid_q[other] || wr_picked_q[other]) || wr_latest_q[other] || wr_addr_q[other] != wr_addr_q[entry]
            || !older_o[entry][other])) begin
          chain_bad[entry] = 1'b1;
        end
      end
    end
  end
`endif

  if (2 ** IDX_W > DEPTH) begin : g_idx_check
    `YDM_ASSERT(pick_idx_range_a, !pick_valid_i || (pick_idx_i < IDX_W'(DEPTH)))
    `YDM_ASSERT(alloc_idx_range_a, !alloc_i || (alloc_idx_i < IDX_W'(DEPTH)))
  end
  `YDM_ASSERT(latest_unique_a, latest_twice == '0)
  `YDM_ASSERT(chain_older_a, chain_bad == '0)
  `YDM_ASSERT(latest_valid_a, (wr_latest_q & ~wr_valid_q) == '0)
  `YDM_ASSERT(oldest_unchained_a, (oldest & chained & ~chained_stale) == '0)
  `YDM_ASSERT(count_matches_a, wr_count_q == ($countones(wr_valid_q) + $countones(gather_rest_q)
                                              + $countones(kept)))
  `YDM_ASSERT(alloc_free_a, (alloc_onehot & ~free_o) == '0)
  `YDM_ASSERT(alloc_or_merge_a, !(alloc_i && merge_i))
  `YDM_ASSERT(merge_full_a, !merge_i || (&alloc_mask_i))
  `YDM_ASSERT(merge_target_a,
              (merge_onehot & ~(wr_valid_q & wr_latest_q & ~pinned_o & ~pick_onehot & ~wr_sent_q)) == '0)
  `YDM_ASSERT(merge_not_partial_a, (merge_onehot & wr_partial_q) == '0)
  `YDM_ASSERT(fill_partial_a, (wr_fill_q & ~wr_partial_q) == '0)
  `YDM_ASSERT(pin_target_a, (pin_onehot & ~(wr_valid_q & ~pin_full_o & ~pick_onehot)) == '0)
  `YDM_ASSERT(unpin_target_a, (unpin_onehot & ~pinned_o) == '0)
  `YDM_ASSERT(pinned_valid_a, ecc_en_i || ((pinned_o & ~wr_valid_q) == '0))
  `YDM_ASSERT(kept_unpinned_a, (pin_onehot & kept) == '0)
  `YDM_ASSERT(kept_one_release_a, $countones(kept & last_unpin) <= 1)
  `YDM_ASSERT(pick_ready_a, (pick_onehot & ~ready_o) == '0)
  `YDM_ASSERT(gather_left_alone_a, (gather & ~pick_onehot & keep_i) == '0)
  `YDM_ASSERT(pick_unpinned_a, (pick_onehot & pinned_o) == '0)
  `YDM_ASSERT(gather_check_pending_a, (gather & ~pick_onehot & ~(wr_valid_q & wr_sent_q)) == '0)
  `YDM_ASSERT(sent_unchained_a, (wr_sent_q & chained & ~chained_stale) == '0)
  `YDM_ASSERT(sent_valid_a, (wr_sent_q & ~wr_valid_q) == '0)
  `YDM_ASSERT(ecc_off_state_a, ecc_en_i || ((wr_sent_q == '0) && (wr_group_q == '0)
                                            && (wr_wait_q == '0) && (gather_rest_q == '0)
                                            && (wr_left_q == '0)))
  `YDM_ASSERT(left_pending_a, (wr_left_q & ~(wr_valid_q & wr_sent_q)) == '0)
  `YDM_ASSERT(left_not_kept_a, (wr_left_q & keep_i) == '0)
  `YDM_ASSERT(left_unpinned_a, (pin_onehot & wr_left_q) == '0)
  `YDM_ASSERT(left_carried_a,
              !(pick_valid_i && check_pick) || ((gather_members & wr_left_q & ~gather) == '0))
  `YDM_ASSERT(group_symmetric_a, wr_group_q == group_transposed)

endmodule
