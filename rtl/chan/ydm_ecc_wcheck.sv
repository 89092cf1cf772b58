`include "ydm_assert.svh"

module ydm_ecc_wcheck
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
#(
    parameter int unsigned CHANNEL_INDEX = 0,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input ecc_inject_t inject_i,
    input logic inject_allow_i,
    output logic inject_done_o,

    // staging line as it is copied into the write data buffer
    input logic wb_we_i,
    input logic wb_merge_i,
    input logic [WRQ_W-1:0] wb_slot_i,
    input wr_line_t stage_line_i,

    // poisoned words, set by a fill
    input logic poison_set_i,
    input logic [WRQ_W-1:0] poison_slot_i,
    input logic [ECC_WORDS-1:0] poison_words_i,

    // words written whole by the merge step of a fill, with their code
    input logic merge_valid_i,
    input logic [WRQ_W-1:0] merge_slot_i,
    input logic [ECC_WORDS-1:0] merge_words_i,
    input logic [ECC_PIECE_CHECK_W-1:0] merge_check_i,

    // check wr on the slots and the writes it carries
    input slot_cmd_t [1:0] slot_i,
    input ecc_slot_t [1:0] ecc_slot_i,
    input logic [WRQ_DEPTH-1:0] gather_i,
    input dram_addr_t [WRQ_DEPTH-1:0] addr_i,
    output ecc_wr_t ecc_wr_o
);

  localparam int unsigned LANES = PIECE_BYTES / ECC_WORDS;
  localparam logic [CHAN_W-1:0] CHAN_ID = CHAN_W'(CHANNEL_INDEX);

  typedef logic [ECC_WORDS-1:0][ECC_CHECK_W-1:0] piece_check_t;

  // words the piece writes whole
  logic [ECC_WORDS-1:0] whole;

  for (genvar w = 0; w < ECC_WORDS; w++) begin : g_whole
    assign whole[w] = &stage_line_i.strb[w*ECC_WORDS+:ECC_WORDS];
  end

  // encode stage
  logic encode_valid;
  logic [ECC_PIECE_CHECK_W-1:0] encode_check;
  logic encode_merge_q;
  logic [WRQ_W-1:0] encode_slot_q;
  logic [ECC_WORDS-1:0] encode_whole_q;

  ydm_ecc_enc #(
      .REGISTERED(1'b1)
  ) u_enc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(enable_i && wb_we_i),
      .data_i (stage_line_i.data),
      .poison_i('0),
      .valid_o(encode_valid),
      .check_o(encode_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      encode_merge_q <= 1'b0;
      encode_slot_q  <= '0;
      encode_whole_q <= '0;
    end else if (enable_i && wb_we_i) begin
      encode_merge_q <= wb_merge_i;
      encode_slot_q  <= wb_slot_i;
      encode_whole_q <= whole;
    end
  end

  // check bytes and written words per write slot
  // A merge replaces the check bytes of the words it writes whole and keeps the others. A word
  // written in part gets its check byte from the fill that completes it.
  piece_check_t [WRQ_DEPTH-1:0] check_q;
  logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0] written_q;
  logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0] poison_q;
  piece_check_t encode_bytes;

  assign encode_bytes = encode_check;

  for (genvar entry = 0; entry < WRQ_DEPTH; entry++) begin : g_entry
    logic encode_here;
    logic poison_here;
    logic merge_here;
    piece_check_t merge_bytes;

    assign merge_here = merge_valid_i && (merge_slot_i == WRQ_W'(entry));
    assign merge_bytes = merge_check_i;

    assign encode_here = encode_valid && (encode_slot_q == WRQ_W'(entry));
    assign poison_here = poison_set_i && (poison_slot_i == WRQ_W'(entry));

    always_ff @(posedge clk_i) begin
      for (int w = 0; w < ECC_WORDS; w++) begin
        if (encode_here && encode_whole_q[w]) begin
          check_q[entry][w] <= encode_bytes[w];
        end else if (merge_here && merge_words_i[w]) begin
          check_q[entry][w] <= merge_bytes[w];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q[entry] <= '0;
        poison_q[entry]  <= '0;
      end else begin
        if (encode_here) begin
          written_q[entry] <= encode_whole_q | (encode_merge_q ? written_q[entry] : '0);
        end else if (merge_here) begin
          written_q[entry] <= written_q[entry] | merge_words_i;
        end
        if (encode_here) begin
          poison_q[entry] <= (encode_merge_q ? poison_q[entry] : '0) & ~encode_whole_q;
        end else if (poison_here) begin
          poison_q[entry] <= poison_q[entry] | poison_words_i;
        end
      end
    end
  end

  // check wr on the slots
  logic check_wr;

  always_comb begin
    check_wr = 1'b0;
    for (int k = 0; k < 2; k++) begin
      check_wr |= enable_i && slot_i[k].cmd.valid && (slot_i[k].cmd.cmd == CMD_WR)
          && ecc_slot_i[k].check;
    end
  end

  // gather, one carried write per 8-byte lane at its column within the group
  logic [LANES-1:0][WRQ_DEPTH-1:0] lane_select;
  piece_check_t [LANES-1:0] lane_check;
  logic [LANES-1:0][ECC_WORDS-1:0] lane_written;
  logic [LANES-1:0][ECC_WORDS-1:0] lane_poison;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_check[lane] = '0;
      lane_written[lane] = '0;
      lane_poison[lane] = '0;
      for (int entry = 0; entry < WRQ_DEPTH; entry++) begin
        lane_select[lane][entry] = check_wr && gather_i[entry]
            && (addr_i[entry].col[ECC_WORD_IDX_W-1:0] == ECC_WORD_IDX_W'(lane));
        lane_check[lane] |= lane_select[lane][entry] ? check_q[entry] : '0;
        lane_written[lane] |= lane_select[lane][entry] ? written_q[entry] : '0;
        lane_poison[lane] |= lane_select[lane][entry] ? poison_q[entry] : '0;
      end
    end
  end

  // payload with poison and the armed injection
  logic inject;
  logic [ECC_CHECK_W-1:0] inject_flip;

  assign inject = check_wr && inject_allow_i && inject_i.arm && (inject_i.channel == CHAN_ID);
  assign inject_flip = inject ? ((ECC_CHECK_W'(1) << inject_i.bit_a)
      ^ (inject_i.two_bits ? (ECC_CHECK_W'(1) << inject_i.bit_b) : '0)) : '0;

  always_comb begin
    ecc_wr_o = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int w = 0; w < ECC_WORDS; w++) begin
        ecc_wr_o.enable[lane*ECC_WORDS+w] = lane_written[lane][w];
        ecc_wr_o.data[(lane*ECC_WORDS+w)*ECC_CHECK_W+:ECC_CHECK_W] = lane_check[lane][w]
            ^ (lane_poison[lane][w] ? ECC_POISON : '0)
            ^ (lane_written[lane][w] ? inject_flip : '0);
      end
    end
  end

  assign inject_done_o = inject;

  // checks
`ifdef YDM_ASSERT_ON
  logic [LANES-1:0] lane_twice;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    assign lane_twice[lane] = !$onehot0(lane_select[lane]);
  end
`endif

  `YDM_ASSERT(one_write_per_lane_a, lane_twice == '0)
  `YDM_ASSERT(merge_not_encoded_a,
              !(merge_valid_i && encode_valid && (merge_slot_i == encode_slot_q)))
  `YDM_ASSERT(carries_a_write_a, check_wr |-> (gather_i != '0))
  `YDM_ASSERT(gather_only_on_check_a, (enable_i && (gather_i != '0)) |-> check_wr)
  `YDM_ASSERT(off_quiet_a, !enable_i |-> ((ecc_wr_o == '0) && !inject_done_o))
  `YDM_ASSERT(gathered_encoded_a, !(encode_valid && check_wr && gather_i[encode_slot_q]))

endmodule
