`include "ydm_assert.svh"

module ydm_sched_mode
  import ydm_pkg::*;
#(
    parameter  int unsigned RDQ_DEPTH = 64,
    parameter  int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W     = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W     = $clog2(WRQ_DEPTH)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // watermarks and batch only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_cfg_t                                sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      drain_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_valid_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_ready_i,
    input  logic       [RDQ_DEPTH-1:0]                rd_urgent_i,
    input  logic       [RDQ_DEPTH-1:0][    SEQ_W-1:0] rd_seq_i,
    input  logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_valid_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_ready_i,
    input  logic       [WRQ_DEPTH-1:0]                wr_urgent_i,
    input  logic       [WRQ_DEPTH-1:0][    SEQ_W-1:0] wr_seq_i,
    input  logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_i,
    input  logic       [      RDQ_W:0]                rd_count_i,
    input  logic       [      WRQ_W:0]                wr_count_i,
    input  logic                                      rd_pick_valid_i,
    input  logic       [    RDQ_W-1:0]                rd_pick_idx_i,
    input  logic                                      wr_pick_valid_i,
    input  logic       [    WRQ_W-1:0]                wr_pick_idx_i,
    input  logic                                      fresh_hit_i,
    output logic                                      write_mode_o,
    output logic                                      act_write_o
);

  localparam int unsigned COUNT_W = (RDQ_W > WRQ_W) ? RDQ_W + 1 : WRQ_W + 1;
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
      rd_elig_q       <= (rd_valid_i & rd_ready_i) != '0;
      wr_elig_q       <= (wr_valid_i & wr_ready_i) != '0;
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

  // read older than write in arrival order, sequence numbers wrap
  logic [SEQ_W-1:0] seq_diff;
  logic             rd_urgent_first;

  assign seq_diff = rd_urgent_seq_q - wr_urgent_seq_q;
  assign rd_urgent_first = rd_urgent_q && (!wr_urgent_q || seq_diff[SEQ_W-1]);

  // mode, batch and the urgent entry the mode was entered for
  logic               write_mode_q;
  logic [        5:0] batch_q;
  logic               lock_q;
  logic               lock_write_q;
  logic [COUNT_W-1:0] lock_idx_q;
  logic [  SEQ_W-1:0] lock_seq_q;
  logic [        3:0] delay_q;
  logic               act_write_q;
  logic               lock_release;
  logic               write_mode_d;
  logic               switch_d;
  logic               switch_urgent;
  logic               switch_wait;
  logic [        5:0] batch_d;
  logic               lock_d;
  logic               lock_write_d;
  logic [COUNT_W-1:0] lock_idx_d;
  logic [  SEQ_W-1:0] lock_seq_d;
  logic [        3:0] delay_d;
  logic               batch_done;

  // The lock names its entry by index and sequence number. The urgent index is a cycle old, so
  // it can name an entry picked in the previous cycle whose slot a new, possibly held, entry has
  // taken, and a lock kept on that entry would hold the mode for ever.
  assign lock_release = lock_q && (lock_write_q ?
      ((wr_pick_valid_i && (COUNT_W'(wr_pick_idx_i) == lock_idx_q)) ||
       !wr_valid_i[WRQ_W'(lock_idx_q)] || (wr_seq_i[WRQ_W'(lock_idx_q)] != lock_seq_q)) :
      ((rd_pick_valid_i && (COUNT_W'(rd_pick_idx_i) == lock_idx_q)) ||
       !rd_valid_i[RDQ_W'(lock_idx_q)] || (rd_seq_i[RDQ_W'(lock_idx_q)] != lock_seq_q)));

  assign batch_done = batch_q >= sched_cfg_i.min_batch;

  always_comb begin
    switch_d      = 1'b0;
    switch_urgent = 1'b0;
    lock_d        = lock_q && !lock_release;
    lock_write_d  = lock_write_q;
    lock_idx_d    = lock_idx_q;
    lock_seq_d    = lock_seq_q;

    if (!lock_q || lock_release) begin
      if (!write_mode_q) begin
        if (wr_urgent_q) begin
          switch_d      = 1'b1;
          switch_urgent = 1'b1;
          lock_d        = 1'b1;
          lock_write_d  = 1'b1;
          lock_idx_d    = COUNT_W'(wr_urgent_idx_q);
          lock_seq_d    = wr_urgent_seq_q;
        end else if (wr_elig_q && (wr_high_q || !rd_elig_q || (drain_i && rd_empty_q))) begin
          switch_d = 1'b1;
        end
      end else begin
        if (rd_urgent_first) begin
          switch_d      = 1'b1;
          switch_urgent = 1'b1;
          lock_d        = 1'b1;
          lock_write_d  = 1'b0;
          lock_idx_d    = COUNT_W'(rd_urgent_idx_q);
          lock_seq_d    = rd_urgent_seq_q;
        end else if (!wr_elig_q || (batch_done && wr_low_q && !(drain_i && rd_empty_q))) begin
          switch_d = 1'b1;
        end
      end
    end
  end

  // An ordinary switch waits up to 15 cycles for the rows already opened for this mode to take
  // their CAS, and the activates go to the next mode from the cycle after. Switching at once
  // would close those rows unused and waste their activates.
  assign switch_wait = switch_d && !switch_urgent && fresh_hit_i && (delay_q != '1);

  always_comb begin
    write_mode_d = write_mode_q;
    batch_d      = batch_q;
    delay_d      = '0;

    if (write_mode_q && wr_pick_valid_i && !batch_done) begin
      batch_d = batch_q + 1'b1;
    end

    if (switch_wait) begin
      delay_d = delay_q + 1'b1;
    end else if (switch_d) begin
      write_mode_d = !write_mode_q;
      if (!write_mode_q) begin
        batch_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q <= 1'b0;
      batch_q      <= '0;
      lock_q       <= 1'b0;
      lock_write_q <= 1'b0;
      lock_idx_q   <= '0;
      lock_seq_q   <= '0;
      delay_q      <= '0;
      act_write_q  <= 1'b0;
    end else begin
      write_mode_q <= write_mode_d;
      batch_q      <= batch_d;
      lock_q       <= lock_d;
      lock_write_q <= lock_write_d;
      lock_idx_q   <= lock_idx_d;
      lock_seq_q   <= lock_seq_d;
      delay_q      <= delay_d;
      act_write_q  <= switch_wait ? !write_mode_q : write_mode_d;
    end
  end

  assign write_mode_o = write_mode_q;
  assign act_write_o  = act_write_q;

  // checks
  `YDM_ASSERT(lock_keeps_mode_a, (lock_q && !lock_release) |-> (write_mode_d == lock_write_q))
  `YDM_ASSERT(lock_matches_mode_a, lock_q |-> (write_mode_q == lock_write_q))

endmodule
