`include "ydm_assert.svh"

module ydm_sched_ready
  import ydm_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [    DEPTH-1:0] valid_i,
    input  logic       [    DEPTH-1:0] ready_i,
    input  logic       [    DEPTH-1:0] hit_i,
    input  logic       [    DEPTH-1:0] urgent_i,
    input  logic       [    DEPTH-1:0] first_i,
    input  logic       [    DEPTH-1:0] oldest_i,
    // only the bank of each entry is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_addr_t [    DEPTH-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_BANKS-1:0] cas_rdy_i,
    input  logic       [NUM_BANKS-1:0] act_rdy_i,
    input  logic       [NUM_BANKS-1:0] bank_open_i,
    input  logic       [NUM_BANKS-1:0] bank_block_i,
    input  logic       [NUM_BANKS-1:0] oldest_miss_i,
    input  logic       [NUM_BANKS-1:0] fresh_i,
    input  logic       [NUM_BANKS-1:0] kept_other_i,
    input  logic       [NUM_BANKS-1:0] first_bank_i,
    output logic       [NUM_BANKS-1:0] has_o,
    output logic       [NUM_BANKS-1:0] hit_o,
    output logic       [NUM_BANKS-1:0] miss_o,
    output logic       [NUM_BANKS-1:0] queued_o,
    output logic       [NUM_BANKS-1:0] queued_hit_o,
    output logic                       eligible_o,
    output logic       [    DEPTH-1:0] cas_q_o,
    output logic       [NUM_BANKS-1:0] cas_bank_q_o,
    output logic       [NUM_BANKS-1:0] act_bank_q_o,
    output logic       [    DEPTH-1:0] act_q_o,
    output logic       [    DEPTH-1:0] act_alt_q_o,
    output logic       [    DEPTH-1:0] urgent_q_o
);

  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0][NUM_BANKS-1:0] bank_onehot;

  assign eligible = valid_i & ready_i;

  for (genvar i = 0; i < DEPTH; i++) begin : g_decode
    assign bank_onehot[i] = NUM_BANKS'(1) << bank_of(addr_i[i]);
  end

  // per bank summaries of this cycle
  always_comb begin
    has_o = '0;
    hit_o = '0;
    miss_o = '0;
    queued_o = '0;
    queued_hit_o = '0;
    eligible_o = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_i[i]) begin
        queued_o |= bank_onehot[i];
        if (hit_i[i]) begin
          queued_hit_o |= bank_onehot[i];
        end
      end
      if (eligible[i]) begin
        has_o |= bank_onehot[i];
        if (hit_i[i]) begin
          hit_o |= bank_onehot[i];
        end else begin
          miss_o |= bank_onehot[i];
        end
        // An entry behind a row kept for the other queue cannot go in this mode. The oldest
        // urgent entry always counts, because its PRE may close that row.
        if (((bank_onehot[i] & kept_other_i) == '0) || oldest_i[i]) begin
          eligible_o = 1'b1;
        end
      end
    end
  end

  // per entry ready vectors
  logic [DEPTH-1:0] cas_d;
  logic [DEPTH-1:0] act_d;
  logic [DEPTH-1:0] act_alt_d;
  logic [NUM_BANKS-1:0] cas_bank_d;
  logic [NUM_BANKS-1:0] act_bank_d;
  logic [DEPTH-1:0] first_d;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      bank = bank_of(addr_i[i]);
      // The bank of the oldest urgent miss takes no other hit, so its precharge can go, and
      // opens no row for another entry. A row opened before still takes its first CAS, because
      // the activate is spent and tRAS holds the precharge anyway.
      cas_d[i] = eligible[i] && hit_i[i] && cas_rdy_i[bank] && !bank_block_i[bank] &&
          (!oldest_miss_i[bank] || fresh_i[bank]);
      act_d[i] = eligible[i] && !hit_i[i] && !bank_open_i[bank] && act_rdy_i[bank] &&
          !bank_block_i[bank] && !(oldest_miss_i[bank] && !oldest_i[i]);
      // the queue that is not the ACT mode's opens a row only for the oldest urgent entry
      act_alt_d[i] = act_d[i] && oldest_i[i];
      first_d[i] = first_i[i] || (hit_i[i] && first_bank_i[bank]);
    end
  end

  // banks with a candidate
  always_comb begin
    cas_bank_d = '0;
    act_bank_d = '0;
    for (int i = 0; i < DEPTH; i++) begin
      cas_bank_d |= cas_d[i] ? bank_onehot[i] : '0;
      act_bank_d |= act_d[i] ? bank_onehot[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_q_o      <= '0;
      cas_bank_q_o <= '0;
      act_bank_q_o <= '0;
      act_q_o      <= '0;
      act_alt_q_o  <= '0;
      urgent_q_o   <= '0;
    end else begin
      cas_q_o      <= cas_d;
      cas_bank_q_o <= cas_bank_d;
      act_bank_q_o <= act_bank_d;
      act_q_o      <= act_d;
      act_alt_q_o  <= act_alt_d;
      urgent_q_o   <= eligible & (urgent_i | first_d);
    end
  end

  // checks
  `YDM_ASSERT(cas_only_hits_a, (cas_q_o & act_q_o) == '0)

endmodule
