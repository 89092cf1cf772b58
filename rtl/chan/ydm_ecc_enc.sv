`include "ydm_assert.svh"

module ydm_ecc_enc
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
#(
    // check bytes one cycle after the data, or in the same cycle for an enclosing stage
    parameter bit REGISTERED = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [PIECE_W-1:0] data_i,
    input logic [ECC_PIECE_WORDS-1:0] poison_i,
    output logic valid_o,
    output logic [ECC_PIECE_CHECK_W-1:0] check_o
);

  logic [ECC_PIECE_WORDS-1:0][ ECC_WORD_W-1:0] words;
  logic [ECC_PIECE_WORDS-1:0][ECC_CHECK_W-1:0] check;

  assign words = data_i;

  // check bytes, poisoned words inverted
  always_comb begin
    for (int w = 0; w < ECC_PIECE_WORDS; w++) begin
      check[w] = ecc_check(words[w], poison_i[w] ? ECC_POISON : '0);
    end
  end

  if (REGISTERED) begin : g_stage
    logic valid_q;
    logic [ECC_PIECE_CHECK_W-1:0] check_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        check_q <= check;
      end
    end

    assign valid_o = valid_q;
    assign check_o = check_q;

    `YDM_ASSERT(latency_a, valid_i |=> valid_o)
    `YDM_ASSERT(no_extra_a, !valid_i |=> !valid_o)
  end else begin : g_through
    assign valid_o = valid_i;
    assign check_o = check;

    `YDM_ASSERT(latency_a, valid_o == valid_i)
  end

  // checks
  `YDM_ASSERT_INIT(row_bits_a, ecc_rows_even())
  `YDM_ASSERT_KNOWN(valid_known_a, valid_o)
  `YDM_ASSERT(check_known_a, valid_o |-> !$isunknown(check_o))

endmodule
