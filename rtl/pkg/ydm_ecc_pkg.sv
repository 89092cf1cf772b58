package ydm_ecc_pkg;

  import ydm_pkg::*;

  // code geometry
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_PIECE_WORDS = PIECE_W / ECC_WORD_W;
  localparam int unsigned ECC_BEAT_WORDS = PHY_DATA_W / ECC_WORD_W;
  localparam int unsigned ECC_PIECE_CHECK_W = ECC_PIECE_WORDS * ECC_CHECK_W;
  localparam int unsigned ECC_BEAT_CHECK_W = ECC_BEAT_WORDS * ECC_CHECK_W;

  // Stored in place of the check byte of a poisoned word. Its weight is even and not zero, so
  // the word decodes as uncorrectable whatever its data.
  localparam logic [ECC_CHECK_W-1:0] ECC_POISON = 8'h7F;

  // H matrix column of each data bit, bit r set when check bit r covers it
  // Data bits 0 to 55 take the weight-3 bytes in increasing order and bits 56 to 63 take 8'h1F
  // rotated left by one more place each, so every check bit covers 26 data bits.
  localparam logic [ECC_CHECK_W-1:0] ECC_H[ECC_WORD_W] = '{
      8'h07,
      8'h0B,
      8'h0D,
      8'h0E,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1A,
      8'h1C,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2A,
      8'h2C,
      8'h31,
      8'h32,
      8'h34,
      8'h38,
      8'h43,
      8'h45,
      8'h46,
      8'h49,
      8'h4A,
      8'h4C,
      8'h51,
      8'h52,
      8'h54,
      8'h58,
      8'h61,
      8'h62,
      8'h64,
      8'h68,
      8'h70,
      8'h83,
      8'h85,
      8'h86,
      8'h89,
      8'h8A,
      8'h8C,
      8'h91,
      8'h92,
      8'h94,
      8'h98,
      8'hA1,
      8'hA2,
      8'hA4,
      8'hA8,
      8'hB0,
      8'hC1,
      8'hC2,
      8'hC4,
      8'hC8,
      8'hD0,
      8'hE0,
      8'h1F,
      8'h3E,
      8'h7C,
      8'hF8,
      8'hF1,
      8'hE3,
      8'hC7,
      8'h8F
  };

  // decode result of one word
  typedef enum logic [1:0] {
    ECC_CLEAN           = 2'd0,
    ECC_CORRECTED_DATA  = 2'd1,
    ECC_CORRECTED_CHECK = 2'd2,
    ECC_UNCORRECTABLE   = 2'd3
  } ecc_status_e;

  typedef struct packed {
    ecc_status_e            status;
    logic [ECC_CHECK_W-1:0] syndrome;
  } ecc_result_t;

  // data bits covered by each check bit, listed
  localparam int unsigned ECC_ROW_BITS = 26;
  localparam int unsigned ECC_INDEX_W = $clog2(ECC_WORD_W);

  function automatic logic [ECC_CHECK_W-1:0][ECC_ROW_BITS-1:0][ECC_INDEX_W-1:0] ecc_taps();
    logic [ECC_CHECK_W-1:0][ECC_ROW_BITS-1:0][ECC_INDEX_W-1:0] taps;
    int unsigned count;
    taps = '0;
    for (int r = 0; r < ECC_CHECK_W; r++) begin
      count = 0;
      for (int d = 0; d < ECC_WORD_W; d++) begin
        if (ECC_H[d][r] && count < ECC_ROW_BITS) begin
          taps[r][count] = ECC_INDEX_W'(d);
          count++;
        end
      end
    end
    return taps;
  endfunction

  localparam logic [ECC_CHECK_W-1:0][ECC_ROW_BITS-1:0][ECC_INDEX_W-1:0] ECC_TAPS = ecc_taps();

  // whether every check bit covers exactly ECC_ROW_BITS data bits, for an elaboration check
  function automatic bit ecc_rows_even();
    int unsigned count;
    for (int r = 0; r < ECC_CHECK_W; r++) begin
      count = 0;
      for (int d = 0; d < ECC_WORD_W; d++) begin
        count += 32'(ECC_H[d][r]);
      end
      if (count != ECC_ROW_BITS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One tree of the 26 covered data bits and one more bit per check bit, 27 inputs and five
  // XOR levels. The covered bits are gathered first so that no constant zero widens the tree.
  function automatic logic [ECC_CHECK_W-1:0] ecc_check(logic [ECC_WORD_W-1:0] word,
                                                       logic [ECC_CHECK_W-1:0] extra);
    logic [ECC_CHECK_W-1:0] check;
    logic [ ECC_ROW_BITS:0] inputs;
    for (int r = 0; r < ECC_CHECK_W; r++) begin
      for (int k = 0; k < ECC_ROW_BITS; k++) begin
        inputs[k] = word[ECC_TAPS[r][k]];
      end
      inputs[ECC_ROW_BITS] = extra[r];
      check[r] = ^inputs;
    end
    return check;
  endfunction

endpackage
