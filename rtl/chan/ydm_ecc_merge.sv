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

  pending_t pending_in;
  pending_t head;
  logic head_valid;
  logic pending_empty;
  logic pending_full;
  logic head_leave;
  logic slot_busy;
  logic slot_taken;
  logic line_taken;
  logic slot_done_q;
  logic line_done_q;
  logic slot_fresh_q;
  logic line_fresh_q;
  wr_line_t slot_hold_q;
  logic [PIECE_W-1:0] line_hold_q;
  wr_line_t piece;
  logic [PIECE_W-1:0] fill_data;
  logic merge_valid_q;
  logic [WRQ_W-1:0] merge_slot_q;
  logic [ECC_WORDS-1:0] merge_poison_q;
  logic [ECC_WORDS-1:0] partial;
  wr_line_t merged;
  logic write_valid_q;
  logic [WRQ_W-1:0] write_slot_q;
  logic [ECC_WORDS-1:0] write_poison_q;
  logic [ECC_WORDS-1:0] write_words_q;
  wr_line_t write_line_q;
  logic check_ready;
  logic [ECC_PIECE_CHECK_W-1:0] check;
  logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0] poison_q;

  // completed fills, at most one per reserve line
  assign pending_in = '{line: fill_i.line, slot: fill_i.ptag[WRQ_W-1:0], poison: fill_poison_i};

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
      .pop_i  (head_leave),
      .data_o (head),
      .empty_o(pending_empty),
      // only empty and full are needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // slot and line reads of the head
  // The head does not read a slot that a merge ahead of it has yet to write back, because the
  // read would miss the merged words.
  assign head_valid = !pending_empty;
  assign slot_busy = (merge_valid_q && (merge_slot_q == head.slot)) ||
      (write_valid_q && (write_slot_q == head.slot));

  assign slot_rd_req_o = head_valid && !slot_done_q && !slot_busy;
  assign slot_rd_slot_o = head.slot;
  assign line_rd_req_o = head_valid && !line_done_q;
  assign line_rd_line_o = head.line;

  assign slot_taken = slot_done_q || slot_rd_gnt_i;
  assign line_taken = line_done_q || line_rd_gnt_i;
  assign head_leave = head_valid && slot_taken && line_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_done_q    <= 1'b0;
      line_done_q    <= 1'b0;
      slot_fresh_q   <= 1'b0;
      line_fresh_q   <= 1'b0;
      merge_valid_q  <= 1'b0;
      merge_slot_q   <= '0;
      merge_poison_q <= '0;
      write_valid_q  <= 1'b0;
      write_slot_q   <= '0;
      write_poison_q <= '0;
      write_words_q  <= '0;
    end else begin
      slot_done_q   <= head_valid && slot_taken && !head_leave;
      line_done_q   <= head_valid && line_taken && !head_leave;
      slot_fresh_q  <= slot_rd_gnt_i;
      line_fresh_q  <= line_rd_gnt_i;
      merge_valid_q <= head_leave;
      write_valid_q <= merge_valid_q;
      if (head_leave) begin
        merge_slot_q   <= head.slot;
        merge_poison_q <= head.poison;
      end
      if (merge_valid_q) begin
        write_slot_q   <= merge_slot_q;
        write_poison_q <= merge_poison_q;
        write_words_q  <= partial;
      end
    end
  end

  // Each read's data is on the buffer output only in the cycle after its grant, so it is kept
  // for a merge whose other read is granted later.
  always_ff @(posedge clk_i) begin
    if (slot_fresh_q) begin
      slot_hold_q <= slot_rd_data_i;
    end
    if (line_fresh_q) begin
      line_hold_q <= line_rd_data_i;
    end
  end

  assign piece     = slot_fresh_q ? slot_rd_data_i : slot_hold_q;
  assign fill_data = line_fresh_q ? line_rd_data_i : line_hold_q;

  // words that the write writes in part
  always_comb begin
    for (int w = 0; w < ECC_WORDS; w++) begin
      partial[w] = (|piece.strb[w*WORD_BYTES+:WORD_BYTES]) &&
          !(&piece.strb[w*WORD_BYTES+:WORD_BYTES]);
    end
  end

  // fill bytes into the unwritten bytes of those words, which are then written whole
  always_comb begin
    merged = piece;
    for (int w = 0; w < ECC_WORDS; w++) begin
      for (int b = w * WORD_BYTES; b < (w + 1) * WORD_BYTES; b++) begin
        if (partial[w] && !piece.strb[b]) begin
          merged.data[b*8+:8] = fill_data[b*8+:8];
        end
        if (partial[w]) begin
          merged.strb[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_valid_q) begin
      write_line_q <= merged;
    end
  end

  // The check byte store applies the poison pattern when it builds the check WR, so the words
  // to poison are passed beside the code.
  ydm_ecc_enc #(
      .REGISTERED(1'b1)
  ) u_enc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (merge_valid_q),
      .data_i  (merged.data),
      .poison_i('0),
      .valid_o (check_ready),
      .check_o (check)
  );

  // write back
  assign slot_wr_req_o  = write_valid_q;
  assign slot_wr_slot_o = write_slot_q;
  assign slot_wr_line_o = write_line_q;

  // A write back comes two cycles after the last read grant of its merge, as an insertion
  // write comes two cycles after its arbiter grant. Stopping the arbiter while a head waits
  // therefore keeps the write port free for every write back.
  assign hole_o         = head_valid;

  // results, in the cycle of the write back
  assign check_valid_o  = write_valid_q && slot_wr_gnt_i;
  assign check_slot_o   = write_slot_q;
  assign check_o        = check;
  assign check_words_o  = write_words_q;
  assign check_poison_o = write_poison_q & write_words_q;
  assign done_o         = check_valid_o;
  assign done_slot_o    = write_slot_q;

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
        poison_q[write_slot_q] <= check_poison_o;
      end
    end
  end

  assign poison_o = poison_q;

  // checks
`ifdef YDM_ASSERT_ON
  logic [ECC_WORDS-1:0] whole_words;
  logic slot_wait_q;
  logic line_wait_q;

  always_comb begin
    for (int w = 0; w < ECC_WORDS; w++) begin
      whole_words[w] = (&slot_wr_line_o.strb[w*WORD_BYTES+:WORD_BYTES]) ||
          !(|slot_wr_line_o.strb[w*WORD_BYTES+:WORD_BYTES]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wait_q <= 1'b0;
      line_wait_q <= 1'b0;
    end else begin
      slot_wait_q <= slot_rd_req_o && !slot_rd_gnt_i;
      line_wait_q <= line_rd_req_o && !line_rd_gnt_i;
    end
  end
`endif

  `YDM_ASSERT(pending_room_a, fill_valid_i |-> !pending_full)
  `YDM_ASSERT(off_idle_a,
              !enable_i |-> !fill_valid_i && !head_valid && !merge_valid_q && !write_valid_q)
  `YDM_ASSERT(encode_before_write_a, write_valid_q |-> check_ready)
  `YDM_ASSERT(write_never_waits_a, slot_wr_req_o |-> slot_wr_gnt_i)
  `YDM_ASSERT(slot_wait_once_a, slot_wait_q && slot_rd_req_o |-> slot_rd_gnt_i)
  `YDM_ASSERT(line_wait_once_a, line_wait_q && line_rd_req_o |-> line_rd_gnt_i)
  `YDM_ASSERT(write_whole_words_a, slot_wr_req_o |-> (whole_words == '1))
  `YDM_ASSERT(write_not_inserted_a, check_valid_o |-> !wb_we_i)
  `YDM_ASSERT(poison_in_part_a, (check_poison_o & ~check_words_o) == '0)
  `YDM_ASSERT(one_merge_per_entry_a, check_valid_o |-> (poison_q[write_slot_q] == '0))
  `YDM_ASSERT(slot_read_after_write_a,
              slot_rd_gnt_i |-> !(write_valid_q && (write_slot_q == slot_rd_slot_o)))
  if (2 ** WRQ_W > WRQ_DEPTH) begin : g_slot_check
    `YDM_ASSERT(fill_slot_range_a, fill_valid_i |-> (fill_i.ptag[WRQ_W-1:0] < WRQ_W'(WRQ_DEPTH)))
  end
  `YDM_ASSERT_KNOWN(head_known_a, head_valid)
  `YDM_ASSERT_KNOWN(done_known_a, done_o)

endmodule
