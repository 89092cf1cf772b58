`include "ydm_assert.svh"

module ydm_ecc_cache
  import ydm_pkg::*;
#(
    parameter int unsigned MAX_READS = 64,
    localparam int unsigned PIN_W = $clog2(MAX_READS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // insertion stage 1
    input  ecc_group_t                  lookup_group_i,
    output logic                        lookup_hit_o,
    output logic       [ECC_LINE_W-1:0] lookup_line_o,

    // reads on the command slots
    output logic                        alloc_ready_o,
    input  logic                        check_rd_i,
    input  ecc_group_t                  check_rd_group_i,
    input  logic                        data_rd_i,
    // the group is checked against the line by an assertion only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ecc_group_t                  data_rd_group_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ECC_LINE_W-1:0] data_rd_line_i,
    output ecc_alloc_t                  alloc_o,
    output ecc_alloc_t                  alloc_prev_o,
    output logic                        evict_o,
    output logic       [ECC_LINE_W-1:0] evict_line_o,

    // line of the oldest urgent read, registered
    input logic                  keep_i,
    input logic [ECC_LINE_W-1:0] keep_line_i,

    // head of the in-order fifo
    input  logic                            retire_i,
    input  logic       [    ECC_LINE_W-1:0] retire_line_i,
    input  logic                            fill_i,
    input  logic       [    ECC_LINE_W-1:0] fill_line_i,
    input  logic       [     ECC_WORDS-1:0] fill_word_en_i,
    input  logic       [       PIECE_W-1:0] fill_data_i,
    input  logic                            update_i,
    input  ecc_group_t                      update_group_i,
    input  logic       [   PIECE_BYTES-1:0] update_mask_i,
    input  logic       [       PIECE_W-1:0] update_data_i,
    input  logic                            read_i,
    input  logic       [    ECC_LINE_W-1:0] read_line_i,
    input  logic       [ECC_WORD_IDX_W-1:0] read_word_i,
    output logic       [    ECC_WORD_W-1:0] read_data_o
);

  localparam int unsigned WORD_BYTES = ECC_WORD_W / 8;

  function automatic logic [ECC_LINE_W-1:0] line_index(logic [ECC_LINES-1:0] onehot);
    logic [ECC_LINE_W-1:0] index;
    index = '0;
    for (int line = 0; line < ECC_LINES; line++) begin
      if (onehot[line]) begin
        index |= ECC_LINE_W'(line);
      end
    end
    return index;
  endfunction

  // tags and pins
  logic [ECC_LINES-1:0] valid_q;
  ecc_group_t [ECC_LINES-1:0] tag_q;
  logic [ECC_LINES-1:0][PIN_W-1:0] pins_q;
  ecc_alloc_t alloc_prev_q;

  // group compares
  logic [ECC_LINES-1:0] lookup_match;
  logic [ECC_LINES-1:0] check_match;
  logic [ECC_LINES-1:0] update_match;
  logic [ECC_LINES-1:0] unpinned;
  logic [ECC_LINES-1:0] replaceable;

  for (genvar line = 0; line < ECC_LINES; line++) begin : g_match
    assign lookup_match[line] = valid_q[line] && (tag_q[line] == lookup_group_i);
    assign check_match[line]  = valid_q[line] && (tag_q[line] == check_rd_group_i);
    assign update_match[line] = valid_q[line] && (tag_q[line] == update_group_i);
    assign unpinned[line]     = (pins_q[line] == '0);
    assign replaceable[line]  = unpinned[line] && !(keep_i && (keep_line_i == ECC_LINE_W'(line)));
  end

  assign lookup_hit_o  = |lookup_match;
  assign lookup_line_o = line_index(lookup_match);

  // victim, the least recently used line that no read in flight references and that the
  // oldest urgent read does not hold
  logic [ECC_LINES-1:0] victim;
  logic [ECC_LINE_W-1:0] victim_line;
  logic check_held;
  logic alloc_new;
  logic touch;
  logic [ECC_LINE_W-1:0] touch_line;

  assign victim_line = line_index(victim);
  assign check_held = |check_match;
  assign alloc_new = check_rd_i && !check_held;
  assign alloc_ready_o = |replaceable;

  assign alloc_o.valid = check_rd_i;
  assign alloc_o.group = check_rd_group_i;
  assign alloc_o.line = check_held ? line_index(check_match) : victim_line;
  assign alloc_prev_o = alloc_prev_q;
  assign evict_o = alloc_new && valid_q[victim_line];
  assign evict_line_o = victim_line;

  assign touch = check_rd_i || data_rd_i;
  assign touch_line = check_rd_i ? alloc_o.line : data_rd_line_i;

  ydm_age_matrix #(
      .DEPTH(ECC_LINES)
  ) u_lru (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (touch),
      .alloc_idx_i(touch_line),
      .req_i      (replaceable),
      .oldest_o   (victim),
      // the order is only used through the victim
      /* verilator lint_off PINCONNECTEMPTY */
      .older_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q <= '0;
      alloc_prev_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      alloc_prev_q <= '0;
    end else begin
      if (alloc_new) begin
        valid_q[victim_line] <= 1'b1;
        tag_q[victim_line]   <= check_rd_group_i;
      end
      alloc_prev_q <= alloc_o;
    end
  end

  // A read pins its line from its issue until it leaves the head of the fifo.
  for (genvar line = 0; line < ECC_LINES; line++) begin : g_pins
    logic pin;
    logic unpin;

    assign pin   = touch && (touch_line == ECC_LINE_W'(line));
    assign unpin = retire_i && (retire_line_i == ECC_LINE_W'(line));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pins_q[line] <= '0;
      end else if (pin && !unpin) begin
        pins_q[line] <= pins_q[line] + 1'b1;
      end else if (unpin && !pin) begin
        pins_q[line] <= pins_q[line] - 1'b1;
      end
    end
  end

  // write port, fills and check wr updates take turns at the fifo head
  logic update_hit;
  logic [ECC_LINE_W-1:0] update_line;
  logic [ECC_LINE_W-1:0] write_line;
  logic [PIECE_W-1:0] write_data;

  assign update_hit  = update_i && (|update_match);
  assign update_line = line_index(update_match);
  assign write_line  = fill_i ? fill_line_i : update_line;
  assign write_data  = fill_i ? fill_data_i : update_data_i;

  // Storage is one 16 x 8 ram per check byte, so that a fill writes whole words
  // and an update writes single bytes in one cycle. The wrapper has no write mask.
  logic [ECC_WORDS-1:0][ECC_WORD_W-1:0] word_rdata;
  logic [ECC_WORD_IDX_W-1:0] read_word_q;

  for (genvar word = 0; word < ECC_WORDS; word++) begin : g_word
    logic read_enable;

    assign read_enable = read_i && (read_word_i == ECC_WORD_IDX_W'(word));

    for (genvar byte_idx = 0; byte_idx < WORD_BYTES; byte_idx++) begin : g_byte
      localparam int unsigned LANE = word * WORD_BYTES + byte_idx;
      logic write_enable;

      assign write_enable = (fill_i && fill_word_en_i[word]) || (update_hit && update_mask_i[LANE]);

      ydm_ram_1r1w #(
          .DEPTH(ECC_LINES),
          .WIDTH(8)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (write_enable),
          .waddr_i(write_line),
          .wdata_i(write_data[LANE*8+:8]),
          .re_i   (read_enable),
          .raddr_i(read_line_i),
          .rdata_o(word_rdata[word][byte_idx*8+:8])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q <= '0;
    end else if (read_i) begin
      read_word_q <= read_word_i;
    end
  end

  assign read_data_o = word_rdata[read_word_q];

  // checks
`ifdef YDM_ASSERT_ON
  logic group_twice;
  logic pin_past_max;
  logic update_word_written;

  assign pin_past_max = touch && (pins_q[touch_line] == PIN_W'(MAX_READS)) &&
      !(retire_i && (retire_line_i == touch_line));
  assign update_word_written = update_mask_i[read_word_i*WORD_BYTES+:WORD_BYTES] != '0;

  always_comb begin
    group_twice = 1'b0;
    for (int first = 0; first < ECC_LINES; first++) begin
      for (int second = first + 1; second < ECC_LINES; second++) begin
        if (valid_q[first] && valid_q[second] && (tag_q[first] == tag_q[second])) begin
          group_twice = 1'b1;
        end
      end
    end
  end

  `YDM_ASSERT(one_line_per_group_a, !group_twice)
  `YDM_ASSERT(lookup_onehot_a, $onehot0(lookup_match))
  `YDM_ASSERT(check_onehot_a, $onehot0(check_match))
  `YDM_ASSERT(update_onehot_a, $onehot0(update_match))
  `YDM_ASSERT(lookup_hit_valid_a, lookup_hit_o |-> valid_q[lookup_line_o])
  `YDM_ASSERT(one_read_a, !(check_rd_i && data_rd_i))
  `YDM_ASSERT(alloc_has_line_a, alloc_new |-> alloc_ready_o)
  `YDM_ASSERT(alloc_unpinned_a, alloc_new |-> (pins_q[victim_line] == '0))
  `YDM_ASSERT(alloc_not_kept_a, alloc_new && keep_i |-> (victim_line != keep_line_i))
  `YDM_ASSERT(alloc_valid_a, alloc_new |=> valid_q[$past(victim_line)])
  `YDM_ASSERT(alloc_tagged_a, alloc_new |=> (tag_q[$past(victim_line)] == $past(check_rd_group_i)))
  `YDM_ASSERT(data_rd_held_a,
              data_rd_i |-> valid_q[data_rd_line_i] && (tag_q[data_rd_line_i] == data_rd_group_i))
  `YDM_ASSERT(pin_overflow_a, !pin_past_max)
  `YDM_ASSERT(pin_underflow_a, retire_i |-> (pins_q[retire_line_i] != '0))
  `YDM_ASSERT(one_head_write_a, !(fill_i && update_i))
  `YDM_ASSERT(fill_words_a, fill_i |-> (fill_word_en_i != '0))
  `YDM_ASSERT(fill_pinned_a, fill_i |-> (pins_q[fill_line_i] != '0))
  `YDM_ASSERT(read_pinned_a, read_i |-> (pins_q[read_line_i] != '0))
  `YDM_ASSERT(flush_alone_a, flush_i |-> !check_rd_i && !data_rd_i)
  `YDM_ASSERT(read_not_filled_a,
              !(read_i && fill_i && (fill_line_i == read_line_i) && fill_word_en_i[read_word_i]))
  `YDM_ASSERT(read_not_updated_a,
              !(read_i && update_hit && (update_line == read_line_i) && update_word_written))
  `YDM_ASSERT_KNOWN(flush_known_a, flush_i)
  `YDM_ASSERT_KNOWN(check_rd_known_a, check_rd_i)
  `YDM_ASSERT_KNOWN(data_rd_known_a, data_rd_i)
  `YDM_ASSERT_KNOWN(retire_known_a, retire_i)
  `YDM_ASSERT_KNOWN(fill_known_a, fill_i)
  `YDM_ASSERT_KNOWN(update_known_a, update_i)
  `YDM_ASSERT_KNOWN(read_known_a, read_i)
`endif

endmodule
