`include "ydm_assert.svh"

module ydm_txq_urg
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [RDQ_DEPTH-1:0] rd_valid_i,
    input logic [RDQ_DEPTH-1:0] rd_age_urgent_i,
    input logic [RDQ_DEPTH-1:0] rd_hold_i,
    input logic [RDQ_DEPTH-1:0][WRQ_W-1:0] rd_hold_idx_i,
    input logic [WRQ_DEPTH-1:0] wr_valid_i,
    input logic [WRQ_DEPTH-1:0] wr_age_urgent_i,
    input logic [WRQ_DEPTH-1:0][RDQ_DEPTH-1:0] wr_war_i,
    input logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_waw_i,
    output logic [RDQ_DEPTH-1:0] rd_urgent_o,
    output logic [WRQ_DEPTH-1:0] wr_urgent_o,
    output logic [WRQ_DEPTH-1:0] wr_held_on_o,
    output logic [WRQ_DEPTH-1:0] wr_refuse_o
);

  logic [WRQ_DEPTH-1:0] held_on;
  logic [WRQ_DEPTH-1:0] held_urgent;
  logic [RDQ_DEPTH-1:0] rd_inherit_d;
  logic [RDQ_DEPTH-1:0] rd_inherit_q;
  logic [WRQ_DEPTH-1:0] wr_inherit_d;
  logic [WRQ_DEPTH-1:0] wr_inherit_q;

  // A held read ranks its write first in write mode, and makes it urgent only once the read
  // is urgent by age. Urgency at once would end read mode for every read after a partial
  // write.
  always_comb begin
    held_on = '0;
    held_urgent = '0;
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      for (int write = 0; write < WRQ_DEPTH; write++) begin
        if (rd_valid_i[read] && rd_hold_i[read] && (rd_hold_idx_i[read] == WRQ_W'(write))) begin
          held_on[write] = 1'b1;
          if (rd_age_urgent_i[read]) begin
            held_urgent[write] = 1'b1;
          end
        end
      end
    end
  end

  assign wr_urgent_o  = wr_valid_i & (wr_age_urgent_i | held_urgent | wr_inherit_q);
  assign wr_held_on_o = wr_valid_i & held_on;
  assign rd_urgent_o = rd_valid_i & (rd_age_urgent_i | rd_inherit_q);

  // Urgency moves one dependency level per cycle. Dependencies point at older
  // entries, so a chain settles within WRQ_DEPTH cycles and cannot feed itself.
  // A dependency on an entry picked in the last cycle can still be set for one cycle,
  // so only valid entries inherit, to keep it off a read allocated into that slot.
  always_comb begin
    wr_inherit_d = '0;
    rd_inherit_d = '0;
    for (int write = 0; write < WRQ_DEPTH; write++) begin
      if (wr_urgent_o[write]) begin
        wr_inherit_d |= wr_waw_i[write];
        rd_inherit_d |= wr_war_i[write];
      end
    end
    wr_inherit_d &= wr_valid_i;
    rd_inherit_d &= rd_valid_i;
  end

  // An urgent or held-on write takes no new forward or merge from the next cycle on, so
  // that later pieces to its address cannot keep it from issuing.
  logic [WRQ_DEPTH-1:0] wr_refuse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_inherit_q <= '0;
      wr_inherit_q <= '0;
      wr_refuse_q  <= '0;
    end else begin
      rd_inherit_q <= rd_inherit_d;
      wr_inherit_q <= wr_inherit_d;
      wr_refuse_q  <= wr_urgent_o | wr_held_on_o;
    end
  end

  assign wr_refuse_o = wr_refuse_q;

endmodule
