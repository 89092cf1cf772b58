module ydm_ecc_fv
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
#(
    parameter int unsigned TASK = 0,
    parameter int unsigned ERRORS = 0,
    parameter int unsigned WORD = 0,
    parameter logic [ECC_PIECE_WORDS-1:0] POISON = '0,
    localparam int unsigned CODE_W = ECC_WORD_W + ECC_CHECK_W,
    localparam int unsigned POS_W = $clog2(CODE_W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [PIECE_W-1:0] data_i,
    input logic [POS_W-1:0] first_i,
    input logic [POS_W-1:0] second_i
);

  localparam int unsigned TASK_CODE = 0;
  localparam int unsigned TASK_STAGE = 1;
  localparam int unsigned BEATS = ECC_PIECE_WORDS / ECC_BEAT_WORDS;

  // reset in the first cycle only
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
  end

  // encoder in the same cycle
  logic enc_valid;
  logic [ECC_PIECE_CHECK_W-1:0] enc_check;

  ydm_ecc_enc #(
      .REGISTERED(1'b0)
  ) u_enc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .data_i  (data_i),
      .poison_i(POISON),
      .valid_o (enc_valid),
      .check_o (enc_check)
  );

  // flipped bits of the watched word, data bits first
  logic [CODE_W-1:0] error_mask;
  logic [CODE_W-1:0] stored;
  logic [PIECE_W-1:0] stored_data;
  logic [ECC_PIECE_CHECK_W-1:0] stored_check;

  always_comb begin
    error_mask = '0;
    if (ERRORS >= 1) begin
      error_mask[first_i] = 1'b1;
    end
    if (ERRORS == 2) begin
      error_mask[second_i] = 1'b1;
    end
    stored = {enc_check[WORD*ECC_CHECK_W+:ECC_CHECK_W], data_i[WORD*ECC_WORD_W+:ECC_WORD_W]} ^
        error_mask;
    stored_data = data_i;
    stored_data[WORD*ECC_WORD_W+:ECC_WORD_W] = stored[0+:ECC_WORD_W];
    stored_check = enc_check;
    stored_check[WORD*ECC_CHECK_W+:ECC_CHECK_W] = stored[ECC_WORD_W+:ECC_CHECK_W];
  end

  always_comb begin
    assume (first_i < POS_W'(CODE_W));
    assume (second_i < POS_W'(CODE_W));
    // the two positions are interchangeable, and ordering them halves the solver time
    assume (ERRORS != 2 || first_i < second_i);
  end

  // one decoder per beat
  logic [BEATS-1:0] dec_valid;
  logic [BEATS-1:0][PHY_DATA_W-1:0] dec_data;
  ecc_result_t [ECC_PIECE_WORDS-1:0] dec_result;
  logic [BEATS-1:0] dec_corrected;
  logic [BEATS-1:0] dec_uncorrectable;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ECC_WORD_W-1:0] fixed;
  ecc_result_t result;
  logic [BEATS-1:0][PHY_DATA_W-1:0] fixed_beat;
  ecc_result_t [ECC_PIECE_WORDS-1:0] result_all;

  for (genvar b = 0; b < BEATS; b++) begin : g_beat
    ydm_ecc_dec u_dec (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enable_i       (1'b1),
        .valid_i        (enc_valid),
        .tag_i          (1'b0),
        .data_i         (stored_data[b*PHY_DATA_W+:PHY_DATA_W]),
        .check_i        (stored_check[b*ECC_BEAT_CHECK_W+:ECC_BEAT_CHECK_W]),
        .valid_o        (dec_valid[b]),
        // the tag only follows the data
        /* verilator lint_off PINCONNECTEMPTY */
        .tag_o          (),
        /* verilator lint_on PINCONNECTEMPTY */
        .data_o         (dec_data[b]),
        .result_o       (dec_result[b*ECC_BEAT_WORDS+:ECC_BEAT_WORDS]),
        .corrected_o    (dec_corrected[b]),
        .uncorrectable_o(dec_uncorrectable[b])
    );

    // decode results of the watched word at the stage input
    if (b == WORD / ECC_BEAT_WORDS) begin : g_watched
      assign syndrome = u_dec.syndrome[WORD%ECC_BEAT_WORDS];
      assign fixed = u_dec.fixed[WORD%ECC_BEAT_WORDS];
      assign result = u_dec.result[WORD%ECC_BEAT_WORDS];
    end
    assign fixed_beat[b] = u_dec.fixed;
    assign result_all[b*ECC_BEAT_WORDS+:ECC_BEAT_WORDS] = u_dec.result;
  end

  function automatic logic [ECC_CHECK_W-1:0] column(logic [POS_W-1:0] position);
    return position < POS_W'(ECC_WORD_W) ? ECC_H[position[$clog2(ECC_WORD_W)-1:0]] :
        ECC_CHECK_W'(1) << position[$clog2(ECC_CHECK_W)-1:0];
  endfunction

  // expected decode of the watched word
  logic [ECC_CHECK_W-1:0] expected_syndrome;
  logic word_ok;

  assign expected_syndrome = (POISON[WORD] ? ECC_POISON : '0) ^ (ERRORS >= 1 ? column(
      first_i
  ) : '0) ^ (ERRORS == 2 ? column(
      second_i
  ) : '0);

  always_comb begin
    if (POISON[WORD]) begin
      // nothing is claimed for a poisoned word with two flipped bits
      word_ok = ERRORS == 2 || (result.status == ECC_UNCORRECTABLE &&
                                (ERRORS == 1 || result.syndrome == ECC_POISON));
    end else if (ERRORS == 0) begin
      word_ok = fixed == data_i[WORD*ECC_WORD_W+:ECC_WORD_W] && result == '0;
    end else if (ERRORS == 1) begin
      word_ok = fixed == data_i[WORD*ECC_WORD_W+:ECC_WORD_W] && result.status ==
          (first_i < POS_W'(ECC_WORD_W) ? ECC_CORRECTED_DATA : ECC_CORRECTED_CHECK);
    end else begin
      word_ok = result.status == ECC_UNCORRECTABLE;
    end
  end

  // Code properties of the watched word. They read no state, so depth 1 covers every cycle.
  // The decode is asserted only where the syndrome is right, which gives the solver two small
  // problems. The decode of two flipped bits as one property did not finish in minutes.
  if (TASK == TASK_CODE) begin : g_code
    always_comb begin
      syndrome_a : assert (syndrome == expected_syndrome);
      decode_a : assert (syndrome != expected_syndrome || word_ok);
    end
  end

  // the stage registers what it decoded
  logic valid_q;
  logic [BEATS-1:0][PHY_DATA_W-1:0] fixed_q;
  ecc_result_t [ECC_PIECE_WORDS-1:0] result_q;
  logic [ECC_PIECE_WORDS-1:0] word_corrected;
  logic [ECC_PIECE_WORDS-1:0] word_uncorrectable;
  logic [BEATS-1:0] flags_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
    fixed_q  <= fixed_beat;
    result_q <= result_all;
  end

  always_comb begin
    for (int w = 0; w < ECC_PIECE_WORDS; w++) begin
      word_corrected[w] = result_q[w].status inside {ECC_CORRECTED_DATA, ECC_CORRECTED_CHECK};
      word_uncorrectable[w] = result_q[w].status == ECC_UNCORRECTABLE;
    end
    for (int b = 0; b < BEATS; b++) begin
      flags_ok[b] = dec_corrected[b] == |word_corrected[b*ECC_BEAT_WORDS+:ECC_BEAT_WORDS] &&
          dec_uncorrectable[b] == |word_uncorrectable[b*ECC_BEAT_WORDS+:ECC_BEAT_WORDS];
    end
  end

  // stage properties against the previous cycle
  if (TASK == TASK_STAGE) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        latency_a : assert (dec_valid == {BEATS{valid_q}});
        stage_a : assert (!valid_q || (dec_data == fixed_q && dec_result == result_q));
        flags_a : assert (!valid_q || flags_ok == '1);
      end
    end
  end

endmodule
