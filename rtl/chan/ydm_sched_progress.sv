`include "ydm_assert.svh"

module ydm_sched_progress
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH),
    localparam int unsigned COUNT_W = (RDQ_W > WRQ_W) ? RDQ_W + 1 : WRQ_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ecc_en_i,
    // only the fields that the bounds name are read
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t sched_cfg_i,
    input timing_set_t tset_i,
    input refresh_cfg_t refresh_cfg_i,
    input phy_cmd_t maint_cmd_i,
    input slot_cmd_t [1:0] slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [7:0] refresh_debt_i,
    input logic maint_urgent_i,
    input logic maint_gnt_i,
    input logic hold_i,
    input logic upd_hold_i,
    input logic seq_cmd_req_i,
    input logic stop_i,
    input logic oldest_valid_i,
    input logic oldest_write_i,
    input logic [COUNT_W-1:0] oldest_idx_i,
    input logic [NUM_BANKS-1:0] oldest_miss_bank_i,
    input logic [NUM_BANKS-1:0] fresh_i,
    input logic act_other_i,
    input logic [NUM_BANKS-1:0] act_bank_i,
    input logic [NUM_BANKS-1:0] pre_bank_i,
    input logic pre_urgent_i
);

  // rows kept for their CAS, from the commands on the slots
  logic [NUM_BANKS-1:0] kept_check_q;
  logic [NUM_BANKS-1:0] slot_pre_kept;
  logic [1:0][NUM_BANKS-1:0] oldest_miss_past_q;

  logic [NUM_BANKS-1:0] kept_check_d;

  always_comb begin
    kept_check_d = kept_check_q;
    for (int s = 0; s < 2; s++) begin
      logic [NUM_BANKS-1:0] bank;
      bank = NUM_BANKS'(1) << {slot_i[s].cmd.bg, slot_i[s].cmd.ba};
      if (slot_i[s].cmd.valid) begin
        unique case (slot_i[s].cmd.cmd)
          CMD_ACT: kept_check_d = kept_check_d | bank;
          CMD_RD, CMD_WR, CMD_PRE, CMD_REFPB: kept_check_d = kept_check_d & ~bank;
          CMD_PREA, CMD_REFAB, CMD_SRE: kept_check_d = '0;
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    slot_pre_kept = '0;
    for (int s = 0; s < 2; s++) begin
      if (slot_i[s].cmd.valid && (slot_i[s].cmd.cmd == CMD_PRE)) begin
        slot_pre_kept |= kept_check_q & (NUM_BANKS'(1) << {slot_i[s].cmd.bg, slot_i[s].cmd.ba});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_check_q       <= '0;
      oldest_miss_past_q <= '0;
    end else begin
      oldest_miss_past_q <= {oldest_miss_past_q[0], oldest_miss_bank_i};
      kept_check_q       <= kept_check_d;
    end
  end

  // oldest urgent entry, cycles counted while traffic may issue
  logic [15:0] urgent_wait_q;
  logic [19:0] urgent_bound;
  logic [19:0] progress_bound;
  logic [19:0] urgent_extra_q;
  logic maint_counted;
  logic oldest_write_q, oldest_seen_q;
  logic [COUNT_W-1:0] oldest_idx_q;
  logic [3:0] piece_cycles;

  always_comb begin
    unique case (tset_i.ratio)
      RATIO_8: piece_cycles = 4'd4;
      RATIO_4: piece_cycles = 4'd8;
      default: piece_cycles = 4'd2;
    endcase
  end

  // Repayment of the refresh debt that a PHY hold or a sequence left above the postpone limit,
  // C + K * T from its first free cycle h. The derating in force is kept by the refresh engine,
  // so K is taken as the larger of its values at the largest and the smallest tREFIpb that the
  // derating table allows. The divide is part of the check only and is never synthesized.
  function automatic int unsigned repay_refreshes(int unsigned excess, int unsigned interval,
                                                  int unsigned close, int unsigned step,
                                                  int unsigned credits);
    int unsigned numerator;
    int unsigned denominator;
    int unsigned count;
    if (credits * interval <= step) begin
      return 32'hffff;
    end
    numerator = (excess + 1) * interval + close;
    numerator = (numerator > step) ? numerator - step : 0;
    denominator = credits * interval - step;
    count = (numerator + denominator - 1) / denominator;
    return (count < 1) ? 1 : count;
  endfunction

  logic [1:0] stop_past_q;
  logic [19:0] repay_left_q;
  logic [19:0] repay_new;
  logic repay_start;
  logic repaying;
  logic refresh_counted;

  always_comb begin
    int unsigned close_wait;
    int unsigned close;
    int unsigned step;
    int unsigned credits;
    int unsigned interval_hi;
    int unsigned interval_lo;
    int unsigned shift_max;
    int unsigned excess;
    int unsigned count;
    close_wait = int'(tset_i.t_ras);
    if (int'(tset_i.t_rtp) > close_wait) close_wait = int'(tset_i.t_rtp);
    if (int'(tset_i.wl) + int'(piece_cycles) + int'(tset_i.t_wr) > close_wait) begin
      close_wait = int'(tset_i.wl) + int'(piece_cycles) + int'(tset_i.t_wr);
    end
    if (int'(tset_i.t_rfcab) < 16 * int'(tset_i.t_pbr2pbr)) begin
      step = int'(tset_i.t_rfcab);
      credits = 16;
      close = close_wait + int'(tset_i.t_rpab) + 8;
    end else begin
      close = close_wait + int'(tset_i.t_rp) + 8;
      step = (int'(tset_i.t_pbr2pbr) > close) ? int'(tset_i.t_pbr2pbr) : close;
      credits = 1;
    end
    shift_max = 0;
    for (int i = 0; i < 8; i++) begin
      if (int'(refresh_cfg_i.derate[i]) > shift_max) shift_max = int'(refresh_cfg_i.derate[i]);
    end
    interval_hi = int'(tset_i.t_refi) >> 4;
    interval_lo = interval_hi >> shift_max;
    excess = (int'(refresh_debt_i) > int'(refresh_cfg_i.postpone_limit)) ?
        int'(refresh_debt_i) - int'(refresh_cfg_i.postpone_limit) : 0;
    count = repay_refreshes(excess, interval_hi, close, step, credits);
    if (repay_refreshes(excess, interval_lo, close, step, credits) > count) begin
      count = repay_refreshes(excess, interval_lo, close, step, credits);
    end
    repay_new = (excess > 0) ? 20'(close + count * step) : '0;
  end

  // h is the second free cycle after a hold, so that the acknowledge has fallen a cycle before
  assign repay_start = (stop_past_q == 2'b10) && !stop_i;
  assign repaying = (repay_left_q != '0) || (repay_start && (repay_new != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_past_q  <= '0;
      repay_left_q <= '0;
    end else begin
      stop_past_q <= {stop_past_q[0], stop_i};
      if (repay_start && (repay_new != '0)) begin
        repay_left_q <= repay_new - 1'b1;
      end else if (repay_left_q != '0) begin
        repay_left_q <= repay_left_q - 1'b1;
      end
    end
  end

  // Refreshes that cannot wait and mode-register commands of the refresh engine add to the
  // bound, and the cycles in which such a refresh waits are not counted. Within a repayment
  // its allowance stands for its refreshes instead.
  assign refresh_counted = maint_urgent_i && !repaying;
  assign maint_counted = maint_gnt_i && (refresh_counted ||
      (maint_cmd_i.cmd inside {CMD_MRR, CMD_MRW, CMD_MPC}));

  // with inline ecc the entry's own extra cas and its wait for a cache line or its fill
  logic [19:0] ecc_extra;

  assign ecc_extra = ecc_en_i ? 20'(tset_i.rl) + 20'(3) * 20'(piece_cycles) +
      20'(tset_i.t_ccd_l) + 20'd8 : '0;

  assign progress_bound = (20'(sched_cfg_i.min_batch) + 20'd3) * 20'(tset_i.t_rc) +
      20'(tset_i.t_rcd) + 20'(tset_i.wl) + 20'(tset_i.t_wr) + 20'(tset_i.t_rtw) +
      20'(tset_i.t_wtr_l) + 20'(4) * 20'(piece_cycles) + 20'd16 + ecc_extra;
  assign urgent_bound = urgent_extra_q + progress_bound;

  logic traffic_counted;
  logic [19:0] extra_now;

  assign traffic_counted = !stop_i && !hold_i && !upd_hold_i && !seq_cmd_req_i &&
      !refresh_counted;
  assign extra_now = (maint_counted ? 20'(tset_i.t_rpab) + 20'(tset_i.t_rfcab) : '0) +
      (repay_start ? repay_new : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_wait_q  <= '0;
      urgent_extra_q <= '0;
      oldest_write_q <= 1'b0;
      oldest_idx_q   <= '0;
      oldest_seen_q  <= 1'b0;
    end else begin
      oldest_seen_q  <= oldest_valid_i;
      oldest_write_q <= oldest_write_i;
      oldest_idx_q   <= oldest_idx_i;
      if (!oldest_valid_i || !oldest_seen_q || (oldest_write_i != oldest_write_q) ||
          (oldest_idx_i != oldest_idx_q)) begin
        urgent_wait_q  <= '0;
        urgent_extra_q <= repay_left_q;
      end else begin
        if (traffic_counted && (urgent_wait_q != '1)) begin
          urgent_wait_q <= urgent_wait_q + 1'b1;
        end
        urgent_extra_q <= urgent_extra_q + extra_now;
      end
    end
  end

  // rows opened for the queue of the other mode, from their ACT to their CAS, counted as for the
  // oldest urgent entry and not while an oldest urgent entry waits
  logic [NUM_BANKS-1:0] kept_seen_q;
  logic [NUM_BANKS-1:0][15:0] kept_wait_q;
  logic [NUM_BANKS-1:0][19:0] kept_extra_q;
  logic kept_counted;

  assign kept_counted = traffic_counted && !oldest_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_seen_q  <= '0;
      kept_wait_q  <= '0;
      kept_extra_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (act_bank_i[b] || !fresh_i[b]) begin
          kept_seen_q[b]  <= act_bank_i[b] && act_other_i;
          kept_wait_q[b]  <= '0;
          kept_extra_q[b] <= repay_left_q;
        end else if (kept_seen_q[b]) begin
          if (kept_counted && (kept_wait_q[b] != '1)) begin
            kept_wait_q[b] <= kept_wait_q[b] + 1'b1;
          end
          kept_extra_q[b] <= kept_extra_q[b] + extra_now;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_kept
    `YDM_ASSERT(
        kept_row_a,
        (slot_pre_kept[b] && pre_bank_i[b]) |-> (pre_urgent_i && oldest_miss_past_q[1][b]))
  end
  `YDM_ASSERT(urgent_bound_a, 20'(urgent_wait_q) <= urgent_bound)
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_kept_cas
    `YDM_ASSERT(kept_cas_bound_a, 20'(kept_wait_q[b]) <= kept_extra_q[b] + progress_bound)
  end

endmodule
