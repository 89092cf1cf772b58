`include "ydm_assert.svh"

module ydm_ecc_merge
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
#(
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // fill data written into a reserve line, the owner tag holds the write's slot
    input logic fill_valid_i,
    // the port field and the tag bits above the slot are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_owner_t fill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ECC_WORDS-1:0] fill_poison_i,

    // return buffer read port
    output logic                line_rd_req_o,
    output logic [RB_IDX_W-1:0] line_rd_line_o,
    input  logic                line_rd_gnt_i,
    input  logic [ PIECE_W-1:0] line_rd_data_i,

    // write data buffer ports
    output logic                 slot_rd_req_o,
    output logic     [WRQ_W-1:0] slot_rd_slot_o,
    input  logic                 slot_rd_gnt_i,
    input  wr_line_t             slot_rd_data_i,
    output logic                 slot_wr_req_o,
    output logic     [WRQ_W-1:0] slot_wr_slot_o,
    output wr_line_t             slot_wr_line_o,
    input  logic                 slot_wr_gnt_i,
    output logic                 hole_o,

    // insertion writes of the write data buffer
    input logic             wb_we_i,
    input logic [WRQ_W-1:0] wb_slot_i,

    // merged words, their check bytes and poison
    output logic                                        check_valid_o,
    output logic [            WRQ_W-1:0]                check_slot_o,
    output logic [ECC_PIECE_CHECK_W-1:0]                check_o,
    output logic [        ECC_WORDS-1:0]                check_words_o,
    output logic [        ECC_WORDS-1:0]                check_poison_o,
    output logic [        WRQ_DEPTH-1:0][ECC_WORDS-1:0] poison_o,
    output logic                                        done_o,
    output logic [            WRQ_W-1:0]                done_slot_o
);

  localparam int unsigned PENDING_DEPTH = 16;
  localparam int unsigned WORD_BYTES = ECC_WORD_W / 8;

  typedef struct packed {
    logic [RB_IDX_W-1:0]  line;
    logic [WRQ_W-1:0]     slot;
    logic [ECC_WORDS-1:0] poison;
  } pending_t;

  typedef enum logic [2:0] {
    MERGE_IDLE     = 3'd0,
    MERGE_SLOT_RD  = 3'd1,
    MERGE_LINE_RD  = 3'd2,
    MERGE_LINE_CAP = 3'd3,
    MERGE_WRITE    = 3'd4
  } merge_state_e;

  merge_state_e state_d, state_q;
  pending_t pending_in;
  pending_t pending_head;
  logic pending_empty;
  logic pending_full;
  logic pending_pop;
  pending_t current_q;
  wr_line_t piece_q;
  logic [ECC_WORDS-1:0] partial_q;
  logic [ECC_WORDS-1:0] partial;
  wr_line_t merged;
  logic encode_valid;
  logic check_ready;
  logic [ECC_PIECE_CHECK_W-1:0] check;
  logic hole_q;
  logic slot_fresh_q;
  logic write_done;
  logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0] poison_q;

  // completed fills, at most one per reserve line
  assign pending_in  = '{line: fill_i.line, slot: fill_i.ptag[WRQ_W-1:0], poison: fill_poison_i};
  assign write_done  = (state_q == MERGE_WRITE) && slot_wr_gnt_i;
  assign pending_pop = ((state_q == MERGE_IDLE) || write_done) && !pending_empty;

  ydm_fifo #(
      .data_t(pending_t),
      .DEPTH (PENDING_DEPTH)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (fill_valid_i),
      .data_i (pending_in),
      .full_o (pending_full),
      .pop_i  (pending_pop),
      .data_o (pending_head),
      .empty_o(pending_empty),
      // only empty and full are needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // steps of one merge
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MERGE_IDLE: begin
        if (!pending_empty) begin
          state_d = MERGE_SLOT_RD;
        end
      end
      MERGE_SLOT_RD: begin
        if (slot_rd_gnt_i) begin
          state_d = MERGE_LINE_RD;
        end
      end
      MERGE_LINE_RD: begin
        if (line_rd_gnt_i) begin
          state_d = MERGE_LINE_CAP;
        end
      end
      MERGE_LINE_CAP: state_d = MERGE_WRITE;
      MERGE_WRITE: begin
        if (slot_wr_gnt_i) begin
          state_d = pending_empty ? MERGE_IDLE : MERGE_SLOT_RD;
        end
      end
      default: state_d = MERGE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= MERGE_IDLE;
      current_q <= '0;
      partial_q <= '0;
      hole_q    <= 1'b0;
      slot_fresh_q <= 1'b0;
    end else begin
      state_q <= state_d;
      hole_q <= (state_q == MERGE_WRITE) && !slot_wr_gnt_i;
      slot_fresh_q <= (state_q == MERGE_SLOT_RD) && slot_rd_gnt_i;
      if (pending_pop) begin
        current_q <= pending_head;
      end
      if (slot_fresh_q) begin
        partial_q <= partial;
      end
    end
  end

  // words that the write writes in part
  always_comb begin
    for (int w = 0; w < ECC_WORDS; w++) begin
      partial[w] = (|slot_rd_data_i.strb[w*WORD_BYTES+:WORD_BYTES]) &&
          !(&slot_rd_data_i.strb[w*WORD_BYTES+:WORD_BYTES]);
    end
  end

  // fill bytes into the unwritten bytes of those words, which are then written whole
  always_comb begin
    merged = piece_q;
    for (int w = 0; w < ECC_WORDS; w++) begin
      for (int b = w * WORD_BYTES; b < (w + 1) * WORD_BYTES; b++) begin
        if (partial_q[w] && !piece_q.strb[b]) begin
          merged.data[b*8+:8] = line_rd_data_i[b*8+:8];
        end
        if (partial_q[w]) begin
          merged.strb[b] = 1'b1;
        end
      end
    end
  end

  // The slot's data is taken in the cycle after its read, which is the first cycle that waits
  // for the line, and the line's data is merged in the cycle after the line read.
  always_ff @(posedge clk_i) begin
    if (slot_fresh_q) begin
      piece_q <= slot_rd_data_i;
    end else if (state_q == MERGE_LINE_CAP) begin
      piece_q <= merged;
    end
  end

  // Check bytes of the merged words. The check byte store applies the poison pattern when it
  // builds the check WR, so the words to poison are passed beside the code.
  assign encode_valid = (state_q == MERGE_LINE_CAP);

  ydm_ecc_enc #(
      .REGISTERED(1'b1)
  ) u_enc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (encode_valid),
      .data_i  (merged.data),
      .poison_i('0),
      .valid_o (check_ready),
      .check_o (check)
  );

  // buffer requests
  assign slot_rd_req_o  = (state_q == MERGE_SLOT_RD);
  assign slot_rd_slot_o = current_q.slot;
  assign line_rd_req_o  = (state_q == MERGE_LINE_RD);
  assign line_rd_line_o = current_q.line;
  assign slot_wr_req_o  = (state_q == MERGE_WRITE);
  assign slot_wr_slot_o = current_q.slot;
  assign slot_wr_line_o = piece_q;

  // An insertion write waits for nothing, so a waiting merge write closes the arbiter to
  // every grant, which leaves the write port free two cycles later.
  assign hole_o         = hole_q;

  // results, in the cycle of the write back
  assign check_valid_o  = slot_wr_req_o && slot_wr_gnt_i;
  assign check_slot_o   = current_q.slot;
  assign check_o        = check;
  assign check_words_o  = partial_q;
  assign check_poison_o = current_q.poison & partial_q;
  assign done_o         = check_valid_o;
  assign done_slot_o    = current_q.slot;

  // poison per word of every slot, cleared by the insertion write of a new entry or of a
  // full overwrite, which writes every word whole
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
    end else begin
      if (wb_we_i) begin
        poison_q[wb_slot_i] <= '0;
      end
      if (check_valid_o) begin
        poison_q[current_q.slot] <= current_q.poison & partial_q;
      end
    end
  end

  assign poison_o = poison_q;

  // checks
`ifdef YDM_ASSERT_ON
  logic [ECC_WORDS-1:0] whole_words;

  always_comb begin
    for (int w = 0; w < ECC_WORDS; w++) begin
      whole_words[w] = (&slot_wr_line_o.strb[w*WORD_BYTES+:WORD_BYTES]) ||
          !(|slot_wr_line_o.strb[w*WORD_BYTES+:WORD_BYTES]);
    end
  end
`endif

  `YDM_ASSERT(pending_room_a, fill_valid_i |-> !pending_full)
  `YDM_ASSERT(off_idle_a, !enable_i |-> !fill_valid_i && (state_q == MERGE_IDLE))
  `YDM_ASSERT(encode_before_write_a, (state_q == MERGE_WRITE) && $past(state_q == MERGE_LINE_CAP)
                                     |-> check_ready)
  `YDM_ASSERT(write_whole_words_a, slot_wr_req_o |-> (whole_words == '1))
  `YDM_ASSERT(write_not_inserted_a, check_valid_o |-> !wb_we_i)
  `YDM_ASSERT(poison_in_part_a, (check_poison_o & ~check_words_o) == '0)
  `YDM_ASSERT(one_merge_per_entry_a, check_valid_o |-> (poison_q[current_q.slot] == '0))
  if (2 ** WRQ_W > WRQ_DEPTH) begin : g_slot_check
    `YDM_ASSERT(fill_slot_range_a, fill_valid_i |-> (fill_i.ptag[WRQ_W-1:0] < WRQ_W'(WRQ_DEPTH)))
  end
  `YDM_ASSERT_KNOWN(state_known_a, state_q)
  `YDM_ASSERT_KNOWN(done_known_a, done_o)

endmodule
