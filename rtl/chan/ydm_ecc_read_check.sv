`include "ydm_assert.svh"

module ydm_ecc_read_check
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // assembled piece of a data rd, in the cycle of its last read data
    input logic                               valid_i,
    input rb_owner_t                          owner_i,
    input logic       [        ECC_WORDS-1:0] need_i,
    input logic                               fill_i,
    input dram_addr_t                         addr_i,
    input logic       [          PIECE_W-1:0] data_i,
    input logic       [ECC_PIECE_CHECK_W-1:0] check_i,

    // return line, one cycle later with ecc on and in the same cycle with it off
    output logic                      valid_o,
    output rb_owner_t                 owner_o,
    output logic                      fill_o,
    output logic      [  PIECE_W-1:0] data_o,
    output logic                      error_o,
    output logic      [ECC_WORDS-1:0] bad_o,

    // error events of the return line
    output logic     [ECC_COUNT_W-1:0] corrected_o,
    output logic     [ECC_COUNT_W-1:0] uncorrectable_o,
    output logic                       log_o,
    output ecc_log_t                   log_entry_o
);

  localparam int unsigned HALVES = PIECE_W / PHY_DATA_W;

  typedef struct packed {
    rb_owner_t            owner;
    logic [ECC_WORDS-1:0] need;
    logic                 fill;
    dram_addr_t           addr;
  } tag_t;

  tag_t tag_in;
  tag_t tag_out;
  logic [HALVES-1:0] valid_half;
  ecc_result_t [ECC_PIECE_WORDS-1:0] result;

  assign tag_in = '{owner: owner_i, need: need_i, fill: fill_i, addr: addr_i};

  // two beat decoders cover the piece, the tag rides in the low one
  ydm_ecc_dec #(
      .tag_t(tag_t)
  ) u_dec_low (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .valid_i        (valid_i),
      .tag_i          (tag_in),
      .data_i         (data_i[PHY_DATA_W-1:0]),
      .check_i        (check_i[ECC_BEAT_CHECK_W-1:0]),
      .valid_o        (valid_half[0]),
      .tag_o          (tag_out),
      .data_o         (data_o[PHY_DATA_W-1:0]),
      .result_o       (result[ECC_BEAT_WORDS-1:0]),
      // the needed words are counted here, not the flags of the whole beat
      /* verilator lint_off PINCONNECTEMPTY */
      .corrected_o    (),
      .uncorrectable_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ydm_ecc_dec u_dec_high (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .valid_i        (valid_i),
      .tag_i          (1'b0),
      .data_i         (data_i[PIECE_W-1:PHY_DATA_W]),
      .check_i        (check_i[ECC_PIECE_CHECK_W-1:ECC_BEAT_CHECK_W]),
      .valid_o        (valid_half[1]),
      .data_o         (data_o[PIECE_W-1:PHY_DATA_W]),
      .result_o       (result[ECC_PIECE_WORDS-1:ECC_BEAT_WORDS]),
      /* verilator lint_off PINCONNECTEMPTY */
      .tag_o          (),
      .corrected_o    (),
      .uncorrectable_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign valid_o = valid_half[0];
  assign owner_o = tag_out.owner;
  assign fill_o  = tag_out.fill;

  // needed words by class
  logic [ECC_PIECE_WORDS-1:0] bad;
  logic [ECC_PIECE_WORDS-1:0] fixed;
  logic [ ECC_WORD_IDX_W-1:0] first_bad;
  logic [ ECC_WORD_IDX_W-1:0] first_fixed;
  logic [ ECC_WORD_IDX_W-1:0] logged;

  always_comb begin
    for (int w = 0; w < ECC_PIECE_WORDS; w++) begin
      bad[w] = valid_o && tag_out.need[w] && (result[w].status == ECC_UNCORRECTABLE);
      fixed[w] = valid_o && tag_out.need[w] &&
          (result[w].status inside {ECC_CORRECTED_DATA, ECC_CORRECTED_CHECK});
    end

    corrected_o = '0;
    uncorrectable_o = '0;
    first_bad = '0;
    first_fixed = '0;
    for (int w = ECC_PIECE_WORDS - 1; w >= 0; w--) begin
      corrected_o = corrected_o + ECC_COUNT_W'(fixed[w]);
      uncorrectable_o = uncorrectable_o + ECC_COUNT_W'(bad[w]);
      if (bad[w]) begin
        first_bad = ECC_WORD_IDX_W'(w);
      end
      if (fixed[w]) begin
        first_fixed = ECC_WORD_IDX_W'(w);
      end
    end
  end

  assign error_o = |bad;
  assign bad_o = bad;
  assign logged = error_o ? first_bad : first_fixed;
  assign log_o = error_o || (|fixed);
  assign log_entry_o = '{
          addr: tag_out.addr,
          word: logged,
          syndrome: result[logged].syndrome,
          uncorrectable: error_o,
          fill: tag_out.fill
      };

  // checks
  `YDM_ASSERT(halves_together_a, valid_half[0] == valid_half[1])
  `YDM_ASSERT(off_clean_a, !enable_i |-> !log_o && !error_o)
  `YDM_ASSERT(log_counted_a, log_o |-> (corrected_o != '0) || (uncorrectable_o != '0))

endmodule
