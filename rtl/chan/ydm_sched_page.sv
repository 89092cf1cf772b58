`include "ydm_assert.svh"

module ydm_sched_page
  import ydm_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // page policy fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_cfg_t                 sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_BANKS-1:0] act_i,
    input  logic       [NUM_BANKS-1:0] cas_i,
    input  logic       [NUM_BANKS-1:0] conflict_pre_i,
    output logic       [NUM_BANKS-1:0] close_ok_o
);

  localparam int unsigned TIME_W = 8;
  localparam int unsigned PAGE_CFG_W = $bits(page_policy_e) + 3 * TIME_W;

  // timeout limits
  logic [    TIME_W-1:0] lower;
  logic [    TIME_W-1:0] upper;
  logic [    TIME_W-1:0] start;
  logic [PAGE_CFG_W-1:0] page_cfg;
  logic [PAGE_CFG_W-1:0] page_cfg_q;
  logic                  loaded_q;
  logic                  restart;

  // A minimum above the maximum wins, so the timeout then stays at the minimum.
  assign lower = sched_cfg_i.page_timeout_min;
  assign upper = (sched_cfg_i.page_timeout_max < lower) ? lower : sched_cfg_i.page_timeout_max;

  always_comb begin
    start = sched_cfg_i.page_timeout;
    if (start < lower) begin
      start = lower;
    end
    if (start > upper) begin
      start = upper;
    end
  end

  // restart every bank after reset and on a new setting
  assign page_cfg = {
    sched_cfg_i.page_policy,
    sched_cfg_i.page_timeout,
    sched_cfg_i.page_timeout_min,
    sched_cfg_i.page_timeout_max
  };
  assign restart = !loaded_q || (page_cfg != page_cfg_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q   <= 1'b0;
      page_cfg_q <= '0;
    end else begin
      loaded_q   <= 1'b1;
      page_cfg_q <= page_cfg;
    end
  end

  logic [NUM_BANKS-1:0][TIME_W-1:0] idle_q;
  logic [NUM_BANKS-1:0][TIME_W-1:0] timeout_q;
  logic [NUM_BANKS-1:0]             used_q;
  logic [NUM_BANKS-1:0]             close_ok_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [TIME_W-1:0] idle_d;
    logic [TIME_W-1:0] timeout_d;
    logic [  TIME_W:0] raised;
    logic [TIME_W-1:0] lowered;
    logic              used_d;

    // raise on a reused row, lower on a conflict
    assign raised  = {1'b0, timeout_q[b]} + {3'b0, timeout_q[b][TIME_W-1:2]} + 1'b1;
    assign lowered = timeout_q[b] >> 1;

    always_comb begin
      timeout_d = timeout_q[b];
      if (cas_i[b] && used_q[b]) begin
        timeout_d = (raised > {1'b0, upper}) ? upper : raised[TIME_W-1:0];
      end else if (conflict_pre_i[b]) begin
        timeout_d = (lowered < lower) ? lower : lowered;
      end
      if (restart || (sched_cfg_i.page_policy != PAGE_ADAPTIVE)) begin
        timeout_d = start;
      end
    end

    // idle time counts from the last ACT or CAS
    always_comb begin
      idle_d = (idle_q[b] != '1) ? idle_q[b] + 1'b1 : idle_q[b];
      used_d = used_q[b];
      if (act_i[b]) begin
        idle_d = '0;
        used_d = 1'b0;
      end else if (cas_i[b]) begin
        idle_d = '0;
        used_d = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        idle_q[b]     <= '0;
        timeout_q[b]  <= '0;
        used_q[b]     <= 1'b0;
        close_ok_q[b] <= 1'b0;
      end else begin
        idle_q[b]    <= idle_d;
        timeout_q[b] <= timeout_d;
        used_q[b]    <= used_d;
        unique case (sched_cfg_i.page_policy)
          PAGE_CLOSED:   close_ok_q[b] <= 1'b1;
          PAGE_ADAPTIVE: close_ok_q[b] <= (idle_d >= timeout_d) && !act_i[b];
          default:       close_ok_q[b] <= 1'b0;
        endcase
      end
    end
  end

  assign close_ok_o = close_ok_q;

  // checks, where a timeout was formed from the settings of the cycle before
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    `YDM_ASSERT(
        timeout_in_limits_a,
        loaded_q && $stable(page_cfg) |-> (timeout_q[b] >= lower) && (timeout_q[b] <= upper))
    `YDM_ASSERT(timeout_restarted_a, restart |=> timeout_q[b] == $past(start))
  end

endmodule
