`include "ydm_assert.svh"

module ydm_txq_rd
  import ydm_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WR_DEPTH = 48,
    parameter int unsigned AGE_W = 12,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned WR_IDX_W = $clog2(WR_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AGE_W-1:0] now_i,
    input slot_cmd_t [1:0] slot_i,
    input logic ecc_en_i,

    // insertion stage 1 compare
    input dram_addr_t cam_addr_i,
    output logic [DEPTH-1:0] match_o,

    // insertion stage 2 write
    input logic alloc_i,
    input logic [IDX_W-1:0] alloc_idx_i,
    input dram_addr_t alloc_addr_i,
    input rb_owner_t alloc_owner_i,
    input logic alloc_fill_i,
    input logic [SEQ_W-1:0] alloc_seq_i,
    input logic alloc_hit_i,
    input logic alloc_hold_i,
    input logic [WR_IDX_W-1:0] alloc_hold_idx_i,
    input logic [AGE_W-1:0] alloc_deadline_i,
    input logic alloc_urgent_i,

    // inline ecc, the new entry's cache line and the cache's broadcasts
    input logic alloc_checked_i,
    input logic [ECC_LINE_W-1:0] alloc_line_i,
    input logic [PIECE_BYTES-1:0] alloc_need_i,
    input ecc_alloc_t cache_alloc_i,
    input logic cache_evict_i,
    input logic [ECC_LINE_W-1:0] cache_victim_i,
    input logic line_free_i,

    // picks, a check rd keeps its entry
    input logic pick_valid_i,
    input logic [IDX_W-1:0] pick_idx_i,
    input logic pick_check_i,
    input logic wr_pick_valid_i,
    input logic [WR_IDX_W-1:0] wr_pick_idx_i,
    input logic [WR_DEPTH-1:0] wr_gone_i,
    input logic [DEPTH-1:0] urgent_i,

    // entry state
    output logic [DEPTH-1:0] valid_o,
    output logic [DEPTH-1:0] ready_o,
    output logic [DEPTH-1:0] hit_o,
    output dram_addr_t [DEPTH-1:0] addr_o,
    output rb_owner_t [DEPTH-1:0] owner_o,
    output logic [DEPTH-1:0][SEQ_W-1:0] seq_o,
    output logic [DEPTH-1:0][DEPTH-1:0] older_o,
    output logic [IDX_W:0] count_o,
    output logic [DEPTH-1:0] hold_o,
    output logic [DEPTH-1:0][WR_IDX_W-1:0] hold_idx_o,
    output logic [DEPTH-1:0] age_urgent_o,
    output logic [DEPTH-1:0] free_o,
    output logic [DEPTH-1:0] checked_o,
    output logic [DEPTH-1:0][ECC_LINE_W-1:0] line_o,
    output logic [DEPTH-1:0] own_check_o,
    output logic [DEPTH-1:0][ECC_WORDS-1:0] need_o,
    output logic [DEPTH-1:0] fill_o,
    output logic keep_o,
    output logic [ECC_LINE_W-1:0] keep_line_o
);

  localparam int unsigned WORD_BYTES = PIECE_BYTES / ECC_WORDS;

  logic [DEPTH-1:0] rd_valid_q;
  dram_addr_t [DEPTH-1:0] rd_addr_q;
  rb_owner_t [DEPTH-1:0] rd_owner_q;
  logic [DEPTH-1:0][SEQ_W-1:0] rd_seq_q;
  logic [DEPTH-1:0] rd_hit_q;
  logic [DEPTH-1:0] rd_hold_q;
  logic [DEPTH-1:0][WR_IDX_W-1:0] rd_hold_idx_q;
  logic [DEPTH-1:0][AGE_W-1:0] rd_deadline_q;
  logic [DEPTH-1:0] rd_age_urgent_q;
  logic [IDX_W:0] rd_count_q;
  logic [DEPTH-1:0] rd_check_ready_q;
  logic [DEPTH-1:0][ECC_LINE_W-1:0] rd_line_q;
  logic [DEPTH-1:0] rd_own_check_q;
  logic [DEPTH-1:0][ECC_WORDS-1:0] rd_need_q;
  logic [DEPTH-1:0] rd_fill_q;

  logic data_pick;
  logic [ECC_WORDS-1:0] alloc_need_words;
  logic [DEPTH-1:0] alloc_onehot;
  logic [DEPTH-1:0] pick_onehot;
  ecc_group_t [DEPTH-1:0] entry_group;
  logic [DEPTH-1:0] line_fetched;
  logic [DEPTH-1:0] line_evicted;
  logic [DEPTH-1:0] release_hold;
  logic [DEPTH-1:0] hit_next;
  logic wr_picked_q;
  logic [WR_IDX_W-1:0] wr_picked_idx_q;

  // a read allocated in the cycle its write is picked drops the hold one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_picked_q <= 1'b0;
      wr_picked_idx_q <= '0;
    end else begin
      wr_picked_q <= wr_pick_valid_i;
      wr_picked_idx_q <= wr_pick_idx_i;
    end
  end

  assign data_pick = pick_valid_i && !pick_check_i;

  // a word is needed when the read needs any of its bytes
  for (genvar word = 0; word < ECC_WORDS; word++) begin : g_need
    assign alloc_need_words[word] = ecc_en_i && (|alloc_need_i[word*WORD_BYTES+:WORD_BYTES]);
  end

  // decode
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_decode
    assign alloc_onehot[entry] = alloc_i && (alloc_idx_i == IDX_W'(entry));
    assign pick_onehot[entry] = pick_valid_i && (pick_idx_i == IDX_W'(entry));
    // with ecc on a write has issued once the check WR that carries it has issued
    assign release_hold[entry] = rd_hold_q[entry] && (ecc_en_i ? wr_gone_i[rd_hold_idx_q[entry]]
        : ((wr_pick_valid_i && (rd_hold_idx_q[entry] == wr_pick_idx_i))
        || (wr_picked_q && (rd_hold_idx_q[entry] == wr_picked_idx_q))));
    assign match_o[entry] = rd_valid_q[entry] && (rd_addr_q[entry] == cam_addr_i);
    assign entry_group[entry] = ecc_group_of(rd_addr_q[entry]);
    assign line_fetched[entry] = rd_valid_q[entry] && cache_alloc_i.valid
        && (entry_group[entry] == cache_alloc_i.group);
    assign line_evicted[entry] = cache_evict_i && rd_check_ready_q[entry]
        && (rd_line_q[entry] == cache_victim_i);
  end

  // row hits follow the issued slots
  ydm_txq_rowhit #(
      .DEPTH(DEPTH)
  ) u_rowhit (
      .addr_i(rd_addr_q),
      .hit_i (rd_hit_q),
      .slot_i(slot_i),
      .hit_o (hit_next)
  );

  // entries
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q[entry] <= 1'b0;
        rd_addr_q[entry] <= '0;
        rd_owner_q[entry] <= '0;
        rd_seq_q[entry] <= '0;
        rd_hit_q[entry] <= 1'b0;
        rd_hold_q[entry] <= 1'b0;
        rd_hold_idx_q[entry] <= '0;
        rd_deadline_q[entry] <= '0;
        rd_age_urgent_q[entry] <= 1'b0;
        rd_check_ready_q[entry] <= 1'b0;
        rd_line_q[entry] <= '0;
        rd_own_check_q[entry] <= 1'b0;
        rd_need_q[entry] <= '0;
        rd_fill_q[entry] <= 1'b0;
      end else if (alloc_onehot[entry]) begin
        rd_fill_q[entry] <= alloc_fill_i;
        rd_valid_q[entry] <= 1'b1;
        rd_addr_q[entry] <= alloc_addr_i;
        rd_owner_q[entry] <= alloc_owner_i;
        rd_seq_q[entry] <= alloc_seq_i;
        rd_hit_q[entry] <= alloc_hit_i;
        rd_hold_q[entry] <= alloc_hold_i;
        rd_hold_idx_q[entry] <= alloc_hold_idx_i;
        rd_deadline_q[entry] <= alloc_deadline_i;
        rd_age_urgent_q[entry] <= alloc_urgent_i;
        rd_check_ready_q[entry] <= alloc_checked_i;
        rd_line_q[entry] <= alloc_line_i;
        rd_own_check_q[entry] <= 1'b0;
        rd_need_q[entry] <= alloc_need_words;
      end else begin
        if (pick_onehot[entry] && pick_check_i) begin
          rd_own_check_q[entry] <= 1'b1;
        end

        // A data rd frees the entry. A check rd on the slots gives its line to every read of
        // its group, and a line that it takes from another group is lost by the reads of that
        // group.
        if (pick_onehot[entry] && !pick_check_i) begin
          rd_valid_q[entry] <= 1'b0;
          rd_check_ready_q[entry] <= 1'b0;
          rd_line_q[entry] <= '0;
          rd_own_check_q[entry] <= 1'b0;
          rd_need_q[entry] <= '0;
        end else if (line_fetched[entry]) begin
          rd_check_ready_q[entry] <= 1'b1;
          rd_line_q[entry] <= cache_alloc_i.line;
        end else if (line_evicted[entry]) begin
          rd_check_ready_q[entry] <= 1'b0;
        end
        rd_hit_q[entry] <= hit_next[entry];
        if (release_hold[entry]) begin
          rd_hold_q[entry] <= 1'b0;
        end
        if (rd_valid_q[entry] && (now_i == rd_deadline_q[entry])) begin
          rd_age_urgent_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
    end else if (alloc_i && !data_pick) begin
      rd_count_q <= rd_count_q + 1'b1;
    end else if (!alloc_i && data_pick) begin
      rd_count_q <= rd_count_q - 1'b1;
    end
  end

  // age order, and the oldest urgent entry for the cache
  logic [DEPTH-1:0] oldest_urgent;

  ydm_age_matrix #(
      .DEPTH(DEPTH)
  ) u_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc_i),
      .alloc_idx_i(alloc_idx_i),
      .req_i      (rd_valid_q & urgent_i),
      .oldest_o   (oldest_urgent),
      .older_o    (older_o)
  );

  // The cache does not replace the line of the oldest urgent entry, so that entry needs at
  // most one check rd. The line is registered to keep it off the victim path, and it is let
  // go in the cycle after the entry's data rd, which pins the line by itself. The late pick
  // valid only gates the result.
  logic keep_any;
  logic keep_picked;
  logic keep_d;
  logic [ECC_LINE_W-1:0] keep_line_d;
  logic keep_q;
  logic [ECC_LINE_W-1:0] keep_line_q;

  always_comb begin
    keep_any = 1'b0;
    keep_picked = 1'b0;
    keep_line_d = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (oldest_urgent[entry] && rd_check_ready_q[entry]) begin
        keep_any = 1'b1;
        keep_picked |= pick_idx_i == IDX_W'(entry);
        keep_line_d |= rd_line_q[entry];
      end
    end
  end

  assign keep_d = keep_any && !(data_pick && keep_picked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q <= 1'b0;
      keep_line_q <= '0;
    end else begin
      keep_q <= keep_d;
      keep_line_q <= keep_line_d;
    end
  end

  // outputs
  assign valid_o = rd_valid_q;
  // without its check bytes an entry needs a free line for its check rd
  assign ready_o = rd_valid_q & ~rd_hold_q & (rd_check_ready_q | {DEPTH{!ecc_en_i || line_free_i}});
  assign hit_o = rd_valid_q & rd_hit_q;
  assign addr_o = rd_addr_q;
  assign owner_o = rd_owner_q;
  assign seq_o = rd_seq_q;
  assign count_o = rd_count_q;
  assign hold_o = rd_valid_q & rd_hold_q;
  assign hold_idx_o = rd_hold_idx_q;
  assign age_urgent_o = rd_valid_q & rd_age_urgent_q;
  assign free_o = ~rd_valid_q;
  assign checked_o = rd_valid_q & rd_check_ready_q;
  assign line_o = rd_line_q;
  assign own_check_o = rd_valid_q & rd_own_check_q;
  assign need_o = rd_need_q;
  assign fill_o = rd_valid_q & rd_fill_q;
  assign keep_o = keep_q;
  assign keep_line_o = keep_line_q;

  // checks
  if (2 ** IDX_W > DEPTH) begin : g_idx_check
    `YDM_ASSERT(pick_idx_range_a, !pick_valid_i || (pick_idx_i < IDX_W'(DEPTH)))
    `YDM_ASSERT(alloc_idx_range_a, !alloc_i || (alloc_idx_i < IDX_W'(DEPTH)))
  end
  `YDM_ASSERT(alloc_free_a, (alloc_onehot & rd_valid_q) == '0)
  `YDM_ASSERT(pick_valid_a, (pick_onehot & ~rd_valid_q) == '0)
  `YDM_ASSERT(count_matches_a, rd_count_q == ($countones(rd_valid_q)))
  `YDM_ASSERT(
      check_pick_needed_a,
      pick_valid_i && pick_check_i |-> ecc_en_i && !rd_check_ready_q[pick_idx_i] && line_free_i)
  `YDM_ASSERT(data_pick_checked_a, data_pick && ecc_en_i |-> rd_check_ready_q[pick_idx_i])
  `YDM_ASSERT(ecc_off_ready_a, !ecc_en_i |-> (rd_check_ready_q == '0) && (rd_line_q == '0))
  `YDM_ASSERT(ecc_off_fields_a, !ecc_en_i |-> (rd_own_check_q == '0) && (rd_need_q == '0))
  `YDM_ASSERT(fetch_evict_apart_a, (line_fetched & line_evicted) == '0)
  `YDM_ASSERT(keep_off_a, !ecc_en_i |-> !keep_q)

endmodule
