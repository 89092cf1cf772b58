`include "ydm_assert.svh"

// The counter holds the cycles left until the spacing has passed, so a value
// of zero means legal in this cycle and a value of at most two means legal two
// cycles from now. That second test is kept in a flop for the ready paths.
module ydm_timing_cnt #(
    parameter int unsigned WIDTH = 8,
    parameter bit KEEP_MAX = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             load_i,
    input  logic [WIDTH-1:0] value_i,
    input  logic             blocks_i,
    output logic             ok_o,
    output logic             zero_o
);

  logic [WIDTH-1:0] count_d;
  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_dec;
  logic             near_d;
  logic             near_q;

  assign count_dec = (count_q != '0) ? count_q - 1'b1 : '0;

  always_comb begin
    count_d = count_dec;
    if (load_i) begin
      if (!KEEP_MAX || (value_i > count_dec)) begin
        count_d = value_i;
      end
    end
  end

  assign near_d = count_d <= WIDTH'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      near_q  <= 1'b1;
    end else begin
      count_q <= count_d;
      near_q  <= near_d;
    end
  end

  assign ok_o   = near_q && !(load_i && blocks_i);
  assign zero_o = count_q == '0;

  // checks
  `YDM_ASSERT(near_matches_count_a, near_q == (count_q <= WIDTH'(2)))

endmodule
