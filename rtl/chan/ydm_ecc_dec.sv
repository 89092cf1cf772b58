`include "ydm_assert.svh"

module ydm_ecc_dec
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
#(
    parameter type tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic valid_i,
    input tag_t tag_i,
    input logic [PHY_DATA_W-1:0] data_i,
    input logic [ECC_BEAT_CHECK_W-1:0] check_i,
    output logic valid_o,
    output tag_t tag_o,
    output logic [PHY_DATA_W-1:0] data_o,
    output ecc_result_t [ECC_BEAT_WORDS-1:0] result_o,
    output logic corrected_o,
    output logic uncorrectable_o
);

  logic [ECC_BEAT_WORDS-1:0][ECC_WORD_W-1:0] words;
  logic [ECC_BEAT_WORDS-1:0][ECC_CHECK_W-1:0] stored;
  logic [ECC_BEAT_WORDS-1:0][ECC_CHECK_W-1:0] syndrome;
  logic [ECC_BEAT_WORDS-1:0][ECC_WORD_W-1:0] flip;
  logic [ECC_BEAT_WORDS-1:0][ECC_CHECK_W-1:0] check_flip;
  logic [ECC_BEAT_WORDS-1:0][ECC_WORD_W-1:0] fixed;
  ecc_result_t [ECC_BEAT_WORDS-1:0] result;
  logic [ECC_BEAT_WORDS-1:0] word_corrected;
  logic [ECC_BEAT_WORDS-1:0] word_uncorrectable;

  assign words  = data_i;
  assign stored = check_i;

  // syndrome and correction per word
  always_comb begin
    for (int w = 0; w < ECC_BEAT_WORDS; w++) begin
      syndrome[w] = ecc_check(words[w], stored[w]);
      for (int d = 0; d < ECC_WORD_W; d++) begin
        flip[w][d] = syndrome[w] == ECC_H[d];
      end
      for (int r = 0; r < ECC_CHECK_W; r++) begin
        check_flip[w][r] = syndrome[w] == ECC_CHECK_W'(1) << r;
      end
      fixed[w] = words[w] ^ flip[w];

      result[w].syndrome = syndrome[w];
      if (syndrome[w] == '0) begin
        result[w].status = ECC_CLEAN;
      end else if (|flip[w]) begin
        result[w].status = ECC_CORRECTED_DATA;
      end else if (|check_flip[w]) begin
        result[w].status = ECC_CORRECTED_CHECK;
      end else begin
        result[w].status = ECC_UNCORRECTABLE;
      end

      word_corrected[w] = result[w].status inside {ECC_CORRECTED_DATA, ECC_CORRECTED_CHECK};
      word_uncorrectable[w] = result[w].status == ECC_UNCORRECTABLE;
    end
  end

  // decode stage
  logic valid_q;
  tag_t tag_q;
  logic [PHY_DATA_W-1:0] data_q;
  ecc_result_t [ECC_BEAT_WORDS-1:0] result_q;
  logic corrected_q;
  logic uncorrectable_q;
  logic load;

  assign load = valid_i && enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= 1'b0;
      tag_q           <= '0;
      result_q        <= '0;
      corrected_q     <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      valid_q         <= load;
      corrected_q     <= load && |word_corrected;
      uncorrectable_q <= load && |word_uncorrectable;
      if (load) begin
        tag_q    <= tag_i;
        result_q <= result;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      data_q <= fixed;
    end
  end

  // bypassed without a cycle when off, so read timing is unchanged
  assign valid_o = enable_i ? valid_q : valid_i;
  assign tag_o = enable_i ? tag_q : tag_i;
  assign data_o = enable_i ? data_q : data_i;
  assign result_o = enable_i ? result_q : '0;
  assign corrected_o = enable_i && corrected_q;
  assign uncorrectable_o = enable_i && uncorrectable_q;

  // checks
  `YDM_ASSERT_INIT(row_bits_a, ecc_rows_even())
  `YDM_ASSERT(latency_a, enable_i && valid_i |=> valid_q)
  `YDM_ASSERT(no_extra_a, !(enable_i && valid_i) |=> !valid_q)
  `YDM_ASSERT(bypass_a, !enable_i |-> valid_o == valid_i && data_o == data_i && result_o == '0)
  `YDM_ASSERT(flags_valid_a, corrected_o || uncorrectable_o |-> valid_o)
  `YDM_ASSERT_KNOWN(valid_known_a, valid_o)

  // the enable is static, so it never falls with a word in the stage
  `YDM_ASSERT(off_empty_a, !enable_i |-> !valid_q)

`ifdef YDM_ASSERT_ON
  for (genvar w = 0; w < ECC_BEAT_WORDS; w++) begin : g_word_checks
    ecc_status_e status;
    logic [ECC_CHECK_W-1:0] word_syndrome;
    assign status = result_q[w].status;
    assign word_syndrome = result_q[w].syndrome;

    `YDM_ASSERT(clean_zero_a, valid_q |-> (status == ECC_CLEAN) == (word_syndrome == '0))
    `YDM_ASSERT(check_weight_a, valid_q && status == ECC_CORRECTED_CHECK |-> $onehot(word_syndrome))
    `YDM_ASSERT(flips_a,
                load |=> $countones(
                    data_q[w*ECC_WORD_W+:ECC_WORD_W] ^ $past(data_i[w*ECC_WORD_W+:ECC_WORD_W])
                ) == (status == ECC_CORRECTED_DATA ? 1 : 0))
    `YDM_ASSERT(poison_flagged_a,
                valid_q && word_syndrome == ECC_POISON |-> status == ECC_UNCORRECTABLE)
    `YDM_ASSERT(flag_or_a,
                valid_q && status != ECC_CLEAN |->
                (status == ECC_UNCORRECTABLE ? uncorrectable_q : corrected_q))
  end
`endif

endmodule
