`include "ydm_assert.svh"

module ydm_age_matrix #(
    parameter int unsigned DEPTH = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                alloc_i,
    input  logic [$clog2(DEPTH)-1:0]            alloc_idx_i,
    input  logic [        DEPTH-1:0]            req_i,
    output logic [        DEPTH-1:0]            oldest_o,
    output logic [        DEPTH-1:0][DEPTH-1:0] older_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);

  logic [DEPTH-1:0] alloc_onehot;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_decode
    assign alloc_onehot[entry] = alloc_i && (alloc_idx_i == IDX_W'(entry));
  end

  // Only the pairs above the diagonal are stored. The pair below is the inverse,
  // so the order is antisymmetric by construction. Reset gives lower index older.
  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    assign older_o[row][row] = 1'b0;

    for (genvar col = row + 1; col < DEPTH; col++) begin : g_col
      logic col_older_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          col_older_q <= 1'b0;
        end else if (alloc_onehot[row]) begin
          col_older_q <= 1'b1;
        end else if (alloc_onehot[col]) begin
          col_older_q <= 1'b0;
        end
      end

      assign older_o[row][col] = col_older_q;
      assign older_o[col][row] = !col_older_q;
    end
  end

  // oldest request
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_oldest
    assign oldest_o[entry] = req_i[entry] && !(|(req_i & older_o[entry]));
  end

  // checks
  `YDM_ASSERT_INIT(depth_valid_a, DEPTH >= 2)
  if (2 ** IDX_W > DEPTH) begin : g_idx_check
    `YDM_ASSERT(alloc_idx_range_a, alloc_i |-> alloc_idx_i < IDX_W'(DEPTH))
  end
  `YDM_ASSERT(oldest_onehot_a, $onehot0(oldest_o))
  `YDM_ASSERT(oldest_found_a, (|req_i) |-> (|oldest_o))
  `YDM_ASSERT(oldest_requested_a, (oldest_o & ~req_i) == '0)
  `YDM_ASSERT(alloc_youngest_a, alloc_i |=> older_o[$past(alloc_idx_i)] == ~(DEPTH'(1) << $past
                                (alloc_idx_i)))

endmodule
