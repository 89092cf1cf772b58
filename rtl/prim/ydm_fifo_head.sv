`include "ydm_assert.svh"

module ydm_fifo_head #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        push_i,
    input  data_t                       data_i,
    output logic                        full_o,
    input  logic                        pop_i,
    output data_t                       data_o,
    output logic                        empty_o,
    output logic  [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  data_t storage_q[DEPTH];
  data_t head_d, head_q;
  logic [PTR_W-1:0] write_ptr_d, write_ptr_q;
  logic [PTR_W-1:0] read_ptr_d, read_ptr_q;
  logic [PTR_W-1:0] read_next;
  logic [COUNT_W-1:0] count_d, count_q;
  logic push_en;
  logic pop_en;

  assign full_o = (count_q == FULL_COUNT);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o = head_q;

  // a push into a full fifo is taken only when the head leaves in the same cycle
  assign push_en = push_i && (!full_o || pop_i) && !flush_i;
  assign pop_en = pop_i && !empty_o && !flush_i;

  assign read_next = (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + 1'b1;

  // pointers
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push_en) begin
      write_ptr_d = (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop_en) begin
      read_ptr_d = read_next;
    end
    if (push_en && !pop_en) begin
      count_d = count_q + 1'b1;
    end else if (pop_en && !push_en) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      count_d     = '0;
    end
  end

  // Head refill. The head is a copy of the array entry at the read pointer, loaded a cycle
  // ahead, so that the select over the array lies before the head flops and not after them.
  always_comb begin
    head_d = head_q;
    if (pop_en) begin
      head_d = (push_en && (write_ptr_q == read_next)) ? data_i : storage_q[read_next];
    end else if (push_en && empty_o) begin
      head_d = data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      head_q      <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
      head_q      <= head_d;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push_en) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  // checks
  `YDM_ASSERT_INIT(depth_valid_a, DEPTH >= 1)
  `YDM_ASSERT(push_when_full_a, push_i && full_o |-> pop_i)
  `YDM_ASSERT(pop_when_empty_a, pop_i |-> !empty_o)
  if (2 ** COUNT_W - 1 > DEPTH) begin : g_count_check
    `YDM_ASSERT(count_range_a, count_q <= FULL_COUNT)
  end
  if (2 ** PTR_W > DEPTH) begin : g_ptr_check
    `YDM_ASSERT(write_ptr_range_a, write_ptr_q <= LAST_SLOT)
    `YDM_ASSERT(read_ptr_range_a, read_ptr_q <= LAST_SLOT)
  end
  `YDM_ASSERT(count_matches_ptr_a,
              (count_q == FULL_COUNT || count_q == '0) == (write_ptr_q == read_ptr_q))
  `YDM_ASSERT(head_matches_array_a, !empty_o |-> head_q == storage_q[read_ptr_q])
  `YDM_ASSERT_KNOWN(full_known_a, full_o)
  `YDM_ASSERT_KNOWN(empty_known_a, empty_o)
  `YDM_COVER(full_push_pop_c, push_i && pop_i && full_o)
  `YDM_COVER(refill_from_push_c, pop_en && push_en && (count_q == COUNT_W'(1)))
  `YDM_COVER(refill_from_array_c, pop_en && (count_q > COUNT_W'(1)))

endmodule
