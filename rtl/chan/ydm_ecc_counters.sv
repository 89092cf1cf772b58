`include "ydm_assert.svh"

module ydm_ecc_counters
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic snapshot_i,
    input logic clear_i,
    // the log entry goes to the register block, not to the counters
    /* verilator lint_off UNUSEDSIGNAL */
    input ecc_event_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ecc_counters_t counters_o
);

  localparam int unsigned CNT_W = 32;

  typedef logic [CNT_W-1:0] count_t;

  function automatic count_t sat_add(count_t acc, logic [ECC_COUNT_W-1:0] inc);
    logic [CNT_W:0] sum;
    sum = {1'b0, acc} + (CNT_W + 1)'(inc);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // events of one cycle, registered before they are accumulated
  typedef struct packed {
    logic [ECC_COUNT_W-1:0] corrected;
    logic [ECC_COUNT_W-1:0] uncorrectable;
    logic                   check_rd;
    logic                   cache_hit;
    logic                   check_wr;
  } counts_t;

  counts_t events_q;
  logic snapshot_q;
  logic clear_q;
  ecc_counters_t live_d, live_q;
  ecc_counters_t next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q   <= '0;
      snapshot_q <= 1'b0;
      clear_q    <= 1'b0;
    end else begin
      events_q <= '{
          corrected: event_i.corrected,
          uncorrectable: event_i.uncorrectable,
          check_rd: event_i.check_rd,
          cache_hit: event_i.cache_hit,
          check_wr: event_i.check_wr
      };
      snapshot_q <= snapshot_i;
      clear_q <= clear_i;
    end
  end

  // live counters
  always_comb begin
    next.corrected = sat_add(live_q.corrected, events_q.corrected);
    next.uncorrectable = sat_add(live_q.uncorrectable, events_q.uncorrectable);
    next.check_rds = sat_add(live_q.check_rds, ECC_COUNT_W'(events_q.check_rd));
    next.cache_hits = sat_add(live_q.cache_hits, ECC_COUNT_W'(events_q.cache_hit));
    next.check_wrs = sat_add(live_q.check_wrs, ECC_COUNT_W'(events_q.check_wr));

    live_d = clear_q ? '0 : next;
  end

  // a snapshot takes the counts before a clear of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      counters_o <= '0;
    end else begin
      live_q <= live_d;
      if (snapshot_q) begin
        counters_o <= next;
      end
    end
  end

  // checks
  `YDM_ASSERT(word_counts_a, (event_i.corrected + event_i.uncorrectable) <= ECC_COUNT_W'(ECC_WORDS))
  `YDM_ASSERT(one_issue_event_a, $onehot0({event_i.check_rd, event_i.cache_hit, event_i.check_wr}))
  `YDM_ASSERT_KNOWN(counters_known_a, counters_o)

endmodule
