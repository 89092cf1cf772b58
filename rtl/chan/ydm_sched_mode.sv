`include "ydm_assert.svh"

module ydm_sched_mode
  import ydm_pkg::*;
#(
    parameter  int unsigned RDQ_DEPTH = 64,
    parameter  int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W     = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W     = $clog2(WRQ_DEPTH),
    localparam int unsigned COUNT_W   = (RDQ_W > WRQ_W) ? RDQ_W + 1 : WRQ_W + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // watermarks and batch only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_cfg_t                                sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [              7:0]            t_rc_i,
    input  logic                                      drain_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_valid_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_ready_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_urgent_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_hit_i,
    input  dram_addr_t [RDQ_DEPTH-1:0]                rd_addr_i,
    input  logic       [RDQ_DEPTH-1:0][    SEQ_W-1:0] rd_seq_i,
    input  logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_valid_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_ready_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_urgent_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_hit_i,
    input  dram_addr_t [WRQ_DEPTH-1:0]                wr_addr_i,
    input  logic       [WRQ_DEPTH-1:0][    SEQ_W-1:0] wr_seq_i,
    input  logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_i,
    input  logic                                      rd_eligible_i,
    input  logic                                      wr_eligible_i,
    input  logic       [      RDQ_W:0]                rd_count_i,
    input  logic       [      WRQ_W:0]                wr_count_i,
    input  logic                                      rd_pick_valid_i,
    input  logic                                      wr_pick_valid_i,
    input  logic                                      fresh_rd_hit_i,
    input  logic                                      fresh_wr_hit_i,
    input  logic                                      cross_rd_hit_i,
    input  logic                                      cross_wr_hit_i,
    input  logic                                      act_other_i,
    output logic                                      write_mode_o,
    output logic                                      act_write_o,
    output logic                                      cross_first_o,
    output logic                                      oldest_valid_o,
    output logic                                      oldest_write_o,
    output logic       [    COUNT_W-1:0]              oldest_idx_o,
    output logic                                      oldest_hit_o,
    output logic       [   NUM_BANKS-1:0]             oldest_bank_o
);

  localparam int unsigned WM_W = RDQ_IDX_W + 1;
  localparam int unsigned CMP_W = (COUNT_W > WM_W) ? COUNT_W : WM_W;

  // oldest eligible urgent entry of each queue
  logic [RDQ_DEPTH-1:0] rd_urgent_elig;
  logic [WRQ_DEPTH-1:0] wr_urgent_elig;
  logic                 rd_urgent_any;
  logic                 wr_urgent_any;
  logic [RDQ_DEPTH-1:0] rd_urgent_onehot;
  logic [WRQ_DEPTH-1:0] wr_urgent_onehot;
  logic [    RDQ_W-1:0] rd_urgent_idx;
  logic [    WRQ_W-1:0] wr_urgent_idx;
  logic [    SEQ_W-1:0] rd_urgent_seq;
  logic [    SEQ_W-1:0] wr_urgent_seq;

  assign rd_urgent_elig = rd_valid_i & rd_ready_i & rd_urgent_i;
  assign wr_urgent_elig = wr_valid_i & wr_ready_i & wr_urgent_i;

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_urgent (
      .cand_i  (rd_urgent_elig),
      .rank_i  (rd_older_i),
      .valid_o (rd_urgent_any),
      .onehot_o(rd_urgent_onehot),
      .idx_o   (rd_urgent_idx)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_urgent (
      .cand_i  (wr_urgent_elig),
      .rank_i  (wr_older_i),
      .valid_o (wr_urgent_any),
      .onehot_o(wr_urgent_onehot),
      .idx_o   (wr_urgent_idx)
  );

  always_comb begin
    rd_urgent_seq = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_urgent_seq |= rd_urgent_onehot[i] ? rd_seq_i[i] : '0;
    end
    wr_urgent_seq = '0;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_urgent_seq |= wr_urgent_onehot[i] ? wr_seq_i[i] : '0;
    end
  end

  // registered summaries
  logic             rd_elig_q;
  logic             wr_elig_q;
  logic             rd_empty_q;
  logic             wr_high_q;
  logic             wr_low_q;
  logic             rd_urgent_q;
  logic             wr_urgent_q;
  logic [RDQ_W-1:0] rd_urgent_idx_q;
  logic [WRQ_W-1:0] wr_urgent_idx_q;
  logic [SEQ_W-1:0] rd_urgent_seq_q;
  logic [SEQ_W-1:0] wr_urgent_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_elig_q       <= 1'b0;
      wr_elig_q       <= 1'b0;
      rd_empty_q      <= 1'b1;
      wr_high_q       <= 1'b0;
      wr_low_q        <= 1'b1;
      rd_urgent_q     <= 1'b0;
      wr_urgent_q     <= 1'b0;
      rd_urgent_idx_q <= '0;
      wr_urgent_idx_q <= '0;
      rd_urgent_seq_q <= '0;
      wr_urgent_seq_q <= '0;
    end else begin
      rd_elig_q       <= rd_eligible_i;
      wr_elig_q       <= wr_eligible_i;
      rd_empty_q      <= rd_count_i == '0;
      wr_high_q       <= CMP_W'(wr_count_i) >= CMP_W'(sched_cfg_i.wr_high_wm);
      wr_low_q        <= CMP_W'(wr_count_i) <= CMP_W'(sched_cfg_i.wr_low_wm);
      rd_urgent_q     <= rd_urgent_any;
      wr_urgent_q     <= wr_urgent_any;
      rd_urgent_idx_q <= rd_urgent_idx;
      wr_urgent_idx_q <= wr_urgent_idx;
      rd_urgent_seq_q <= rd_urgent_seq;
      wr_urgent_seq_q <= wr_urgent_seq;
    end
  end

  // oldest urgent entry of the channel, sequence numbers wrap
  logic [SEQ_W-1:0] seq_diff;
  logic             rd_urgent_first;
  logic             oldest_q;
  logic             oldest_write_q;
  logic [COUNT_W-1:0] oldest_idx_q;
  logic [SEQ_W-1:0] oldest_seq_q;

  assign seq_diff = rd_urgent_seq_q - wr_urgent_seq_q;
  assign rd_urgent_first = rd_urgent_q && (!wr_urgent_q || seq_diff[SEQ_W-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q       <= 1'b0;
      oldest_write_q <= 1'b0;
      oldest_idx_q   <= '0;
      oldest_seq_q   <= '0;
    end else begin
      oldest_q       <= rd_urgent_q || wr_urgent_q;
      oldest_write_q <= !rd_urgent_first;
      oldest_idx_q   <= rd_urgent_first ? COUNT_W'(rd_urgent_idx_q) : COUNT_W'(wr_urgent_idx_q);
      oldest_seq_q   <= rd_urgent_first ? rd_urgent_seq_q : wr_urgent_seq_q;
    end
  end

  // The registered index can name an entry picked since, whose slot a new entry may have
  // taken, so the sequence number confirms it before it is used.
  logic             oldest_live;
  logic [RDQ_W-1:0] oldest_rd_idx;
  logic [WRQ_W-1:0] oldest_wr_idx;
  logic             oldest_hold;

  assign oldest_rd_idx = RDQ_W'(oldest_idx_q);
  assign oldest_wr_idx = WRQ_W'(oldest_idx_q);
  assign oldest_live = oldest_q && (oldest_write_q ?
      (wr_valid_i[oldest_wr_idx] && (wr_seq_i[oldest_wr_idx] == oldest_seq_q)) :
      (rd_valid_i[oldest_rd_idx] && (rd_seq_i[oldest_rd_idx] == oldest_seq_q)));

  assign oldest_valid_o = oldest_live;
  assign oldest_write_o = oldest_write_q;
  assign oldest_idx_o   = oldest_idx_q;
  assign oldest_hit_o   = oldest_write_q ? wr_hit_i[oldest_wr_idx] : rd_hit_i[oldest_rd_idx];
  assign oldest_bank_o  = NUM_BANKS'(1) << bank_of(
      oldest_write_q ? wr_addr_i[oldest_wr_idx] : rd_addr_i[oldest_rd_idx]);

  // mode state
  logic             write_mode_q;
  logic [      5:0] batch_q;
  logic [      3:0] delay_q;
  logic             act_write_q;
  logic             cas_done_q;
  logic [      7:0] run_q;
  logic             cross_first_q;
  logic             served_q;
  logic [      5:0] served_count_q;
  logic [      7:0] gap_q;
  logic             write_mode_d;
  logic [      5:0] batch_d;
  logic [      3:0] delay_d;
  logic             switch_d;
  logic             switch_urgent;
  logic             switch_wait;
  logic             batch_done;
  logic             cas_now;
  logic             fresh_hit;
  logic             cross_own;
  logic             own_eligible;
  logic             own_urgent;
  logic             served;
  logic             oldest_here;
  logic             oldest_there;

  assign cas_now = write_mode_q ? wr_pick_valid_i : rd_pick_valid_i;
  assign fresh_hit = write_mode_q ? fresh_wr_hit_i : fresh_rd_hit_i;
  assign cross_own = write_mode_q ? cross_wr_hit_i : cross_rd_hit_i;
  assign batch_done = batch_q >= sched_cfg_i.min_batch;
  assign own_eligible = write_mode_q ? wr_elig_q : rd_elig_q;
  assign own_urgent = write_mode_q ? wr_urgent_q : rd_urgent_q;

  // The oldest urgent entry keeps the mode of its queue until its CAS. The picks come a cycle
  // late, and the entry's valid bit has dropped by then.
  assign oldest_hold = oldest_live;
  assign oldest_here = oldest_hold && (oldest_write_q == write_mode_q);
  assign oldest_there = oldest_hold && (oldest_write_q != write_mode_q);

  // A mode entered for the oldest urgent entry serves its own urgent entries up to the minimum
  // batch, each within tRC of the last, before the other queue's oldest entry may end it.
  assign served = served_q && (served_count_q < sched_cfg_i.min_batch) && own_urgent &&
      (gap_q < t_rc_i);

  // Once an ACT has opened a row for the other queue, the change of mode is kept. The mode ends
  // when its own rows have had their CAS, or after MIN_BATCH more CASes or tRC, so a refilling
  // queue cannot strand the row. Only a row that the mode before opened for this queue holds it
  // longer.
  logic       committed_q;
  logic [5:0] commit_cas_q;
  logic [7:0] commit_run_q;
  logic       commit_end;

  assign commit_end = committed_q && !oldest_hold && !served && !cross_own &&
      ((cas_done_q && !fresh_hit) || (commit_cas_q >= sched_cfg_i.min_batch) ||
       (commit_run_q >= t_rc_i));

  // A change for the oldest urgent entry can leave a row opened for the other queue before its
  // CAS. This mode then ends after its first CAS, once it owes the oldest entry nothing.
  logic cross_left;

  assign cross_left = (write_mode_q ? cross_rd_hit_i : cross_wr_hit_i) && !committed_q &&
      !served && cas_done_q;

  // The other queue's oldest urgent entry ends the mode after its first CAS, or later if rows
  // that the mode before opened for this queue still wait, and after tRC at the latest.
  always_comb begin
    switch_d      = 1'b0;
    switch_urgent = 1'b0;
    if (!oldest_here) begin
      if (oldest_there && !served &&
          ((cas_done_q && !cross_own) || (run_q >= t_rc_i) || !own_eligible)) begin
        switch_d      = 1'b1;
        switch_urgent = 1'b1;
      end else if (commit_end || cross_left) begin
        switch_d = 1'b1;
      end else if (!write_mode_q) begin
        if (wr_elig_q && (wr_high_q || !rd_elig_q || (drain_i && rd_empty_q))) begin
          switch_d = 1'b1;
        end
      end else begin
        if (!wr_elig_q || (batch_done && wr_low_q && !(drain_i && rd_empty_q))) begin
          switch_d = 1'b1;
        end
      end
    end
  end

  // An ordinary switch waits for the rows already opened for this mode to take their CAS, up to
  // the mode's first CAS and then for up to 15 cycles, and the activates go to the next mode
  // from the cycle after. Switching at once would close those rows unused and waste their
  // activates, and a mode just entered still waits out its turnaround. Rows that the mode
  // before opened for this one are waited for without a limit, because their hits rank first.
  assign switch_wait = switch_d && !switch_urgent && !commit_end &&
      (cross_own || (fresh_hit && (!cas_done_q || (delay_q != '1))));

  always_comb begin
    write_mode_d = write_mode_q;
    batch_d      = batch_q;
    delay_d      = '0;

    if (write_mode_q && wr_pick_valid_i && !batch_done) begin
      batch_d = batch_q + 1'b1;
    end

    if (switch_wait) begin
      delay_d = (cas_done_q && (delay_q != '1)) ? delay_q + 1'b1 : delay_q;
    end else if (switch_d) begin
      write_mode_d = !write_mode_q;
      if (!write_mode_q) begin
        batch_d = '0;
      end
    end
  end

  logic mode_change;

  assign mode_change = write_mode_d != write_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q   <= 1'b0;
      batch_q        <= '0;
      delay_q        <= '0;
      act_write_q    <= 1'b0;
      cas_done_q     <= 1'b0;
      run_q          <= '0;
      cross_first_q  <= 1'b0;
      served_q       <= 1'b0;
      served_count_q <= '0;
      gap_q          <= '0;
      committed_q    <= 1'b0;
      commit_cas_q   <= '0;
      commit_run_q   <= '0;
    end else begin
      write_mode_q <= write_mode_d;
      batch_q      <= batch_d;
      delay_q      <= delay_d;
      act_write_q  <= (switch_wait || (!mode_change && (committed_q || act_other_i))) ?
          !write_mode_q : write_mode_d;
      if (mode_change) begin
        cas_done_q     <= 1'b0;
        run_q          <= '0;
        cross_first_q  <= 1'b0;
        served_q       <= switch_urgent;
        served_count_q <= '0;
        gap_q          <= '0;
        committed_q    <= 1'b0;
        commit_cas_q   <= '0;
        commit_run_q   <= '0;
      end else begin
        committed_q <= committed_q || act_other_i;
        if (committed_q) begin
          if (cas_now && (commit_cas_q != '1)) begin
            commit_cas_q <= commit_cas_q + 1'b1;
          end
          if (commit_run_q != '1) begin
            commit_run_q <= commit_run_q + 1'b1;
          end
        end
        cas_done_q <= cas_done_q || cas_now;
        cross_first_q <= run_q >= t_rc_i;
        if (run_q != '1) begin
          run_q <= run_q + 1'b1;
        end
        if (cas_now) begin
          gap_q <= '0;
          if (served_count_q != '1) begin
            served_count_q <= served_count_q + 1'b1;
          end
        end else if (gap_q != '1) begin
          gap_q <= gap_q + 1'b1;
        end
      end
    end
  end

  assign write_mode_o = write_mode_q;
  assign act_write_o  = act_write_q;
  assign cross_first_o = cross_first_q;

  // checks
  `YDM_ASSERT(urgent_mode_kept_a, oldest_here |-> !mode_change)
  `YDM_ASSERT(oldest_from_urgent_a, oldest_q |-> $past(rd_urgent_any || wr_urgent_any, 2))
  `YDM_ASSERT(urgent_switch_toward_a, switch_urgent |-> oldest_there)
  `YDM_ASSERT(commit_end_kept_a, commit_end |-> mode_change)
  `YDM_ASSERT(cross_row_kept_a, (mode_change && cross_own) |-> switch_urgent)

endmodule
