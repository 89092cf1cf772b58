`include "ydm_assert.svh"

module ydm_counters
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic snapshot_i,
    input logic clear_i,
    input slot_cmd_t [1:0] slot_i,
    // only the ratio is read
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_set_t tset_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RDQ_W:0] rd_count_i,
    input logic [WRQ_W:0] wr_count_i,
    input logic [7:0] refresh_debt_i,
    input logic upd_ack_i,
    output chan_counters_t counters_o
);

  localparam int unsigned CNT_W = 32;
  localparam int unsigned PEAK_W = 8;
  localparam int unsigned EVENT_W = 2;
  localparam int unsigned BUSY_W = 5;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [PEAK_W-1:0] peak_t;

  // events of one cycle, registered before they are accumulated
  typedef struct packed {
    logic               cycle;
    logic [EVENT_W-1:0] rd_cas;
    logic [EVENT_W-1:0] wr_cas;
    logic [EVENT_W-1:0] row_hits;
    logic [EVENT_W-1:0] row_misses;
    logic [EVENT_W-1:0] turnarounds;
    logic [EVENT_W-1:0] acts;
    logic [EVENT_W-1:0] refreshes;
    logic [BUSY_W-1:0]  busy;
    logic               update;
    peak_t              rd_count;
    peak_t              wr_count;
    peak_t              debt;
  } events_t;

  function automatic count_t sat_add(count_t acc, peak_t inc);
    logic [CNT_W:0] sum;
    sum = {1'b0, acc} + {{(CNT_W + 1 - PEAK_W) {1'b0}}, inc};
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  function automatic peak_t widen(logic [EVENT_W-1:0] value);
    return {{(PEAK_W - EVENT_W) {1'b0}}, value};
  endfunction

  // a cas is a miss when it is the first cas to its bank since an act to that bank
  logic [NUM_BANKS-1:0] act_pending_d, act_pending_q;
  logic last_cas_valid_d, last_cas_valid_q;
  logic last_cas_write_d, last_cas_write_q;
  logic upd_ack_q;
  events_t events_d, events_q;
  logic snapshot_q;
  logic clear_q;

  always_comb begin
    logic [BANK_W-1:0] bank;
    logic              is_cas;
    logic              is_write;

    act_pending_d    = act_pending_q;
    last_cas_valid_d = last_cas_valid_q;
    last_cas_write_d = last_cas_write_q;
    events_d         = '0;

    // slot 0 reaches the device first
    for (int s = 0; s < 2; s++) begin
      bank     = {slot_i[s].cmd.bg, slot_i[s].cmd.ba};
      is_write = (slot_i[s].cmd.cmd == CMD_WR);
      is_cas   = slot_i[s].cmd.valid && ((slot_i[s].cmd.cmd == CMD_RD) || is_write);

      if (is_cas) begin
        events_d.busy = events_d.busy + BUSY_W'(burst_cycles(tset_i.ratio));
        if (is_write) begin
          events_d.wr_cas = events_d.wr_cas + 1'b1;
        end else begin
          events_d.rd_cas = events_d.rd_cas + 1'b1;
        end
        if (act_pending_d[bank]) begin
          events_d.row_misses = events_d.row_misses + 1'b1;
        end else begin
          events_d.row_hits = events_d.row_hits + 1'b1;
        end
        if (last_cas_valid_d && (last_cas_write_d != is_write)) begin
          events_d.turnarounds = events_d.turnarounds + 1'b1;
        end
        act_pending_d[bank] = 1'b0;
        last_cas_valid_d    = 1'b1;
        last_cas_write_d    = is_write;
      end

      if (slot_i[s].cmd.valid && (slot_i[s].cmd.cmd == CMD_ACT)) begin
        events_d.acts = events_d.acts + 1'b1;
        act_pending_d[bank] = 1'b1;
      end

      if (slot_i[s].cmd.valid &&
          ((slot_i[s].cmd.cmd == CMD_REFPB) || (slot_i[s].cmd.cmd == CMD_REFAB))) begin
        events_d.refreshes = events_d.refreshes + 1'b1;
      end
    end

    events_d.cycle    = 1'b1;
    events_d.update   = upd_ack_i && !upd_ack_q;
    events_d.rd_count = PEAK_W'(rd_count_i);
    events_d.wr_count = PEAK_W'(wr_count_i);
    events_d.debt     = refresh_debt_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_pending_q    <= '0;
      last_cas_valid_q <= 1'b0;
      last_cas_write_q <= 1'b0;
      upd_ack_q        <= 1'b0;
      events_q         <= '0;
      snapshot_q       <= 1'b0;
      clear_q          <= 1'b0;
    end else begin
      act_pending_q    <= act_pending_d;
      last_cas_valid_q <= last_cas_valid_d;
      last_cas_write_q <= last_cas_write_d;
      upd_ack_q        <= upd_ack_i;
      events_q         <= events_d;
      snapshot_q       <= snapshot_i;
      clear_q          <= clear_i;
    end
  end

  // live counters
  // the live debt field copies the input, only its snapshot is read
  /* verilator lint_off UNUSEDSIGNAL */
  chan_counters_t live_d, live_q;
  /* verilator lint_on UNUSEDSIGNAL */
  chan_counters_t next;

  always_comb begin
    next.cycles = sat_add(live_q.cycles, {7'd0, events_q.cycle});
    next.busy = sat_add(live_q.busy, PEAK_W'(events_q.busy));
    next.row_hits = sat_add(live_q.row_hits, widen(events_q.row_hits));
    next.row_misses = sat_add(live_q.row_misses, widen(events_q.row_misses));
    next.turnarounds = sat_add(live_q.turnarounds, widen(events_q.turnarounds));
    next.rd_cas = sat_add(live_q.rd_cas, widen(events_q.rd_cas));
    next.wr_cas = sat_add(live_q.wr_cas, widen(events_q.wr_cas));
    next.acts = sat_add(live_q.acts, widen(events_q.acts));
    next.refreshes = sat_add(live_q.refreshes, widen(events_q.refreshes));
    next.updates = sat_add(live_q.updates, {7'd0, events_q.update});
    next.rdq_occ_acc = sat_add(live_q.rdq_occ_acc, events_q.rd_count);
    next.wrq_occ_acc = sat_add(live_q.wrq_occ_acc, events_q.wr_count);

    next.rdq_occ_peak = (events_q.rd_count > live_q.rdq_occ_peak) ?
        events_q.rd_count : live_q.rdq_occ_peak;
    next.wrq_occ_peak = (events_q.wr_count > live_q.wrq_occ_peak) ?
        events_q.wr_count : live_q.wrq_occ_peak;

    next.refresh_debt = events_q.debt;
    next.refresh_debt_peak = (events_q.debt > live_q.refresh_debt_peak) ?
        events_q.debt : live_q.refresh_debt_peak;

    live_d = next;
    if (clear_q) begin
      live_d = '0;
    end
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

  // assertions
  `YDM_ASSERT(
      a_one_cas_per_cycle,
      !(slot_i[0].cmd.valid && slot_i[1].cmd.valid && (slot_i[0].cmd.cmd inside {CMD_RD, CMD_WR}) && (slot_i[1].cmd.cmd inside {CMD_RD, CMD_WR})))
  `YDM_ASSERT(
      a_peak_bounds,
      (live_q.rdq_occ_peak <= PEAK_W'(RDQ_DEPTH)) && (live_q.wrq_occ_peak <= PEAK_W'(WRQ_DEPTH)))
  `YDM_ASSERT_KNOWN(a_counters_known, counters_o)

endmodule
