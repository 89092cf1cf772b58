`include "ydm_assert.svh"

module ydm_port_arb
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned CHANNEL_INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // settings of ports beyond NUM_PORTS and the return settings are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input port_cfg_t [MAX_PORTS-1:0] port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PORTS-1:0] rd_req_valid_i,
    input rd_piece_t [NUM_PORTS-1:0] rd_req_i,
    output logic [NUM_PORTS-1:0] rd_gnt_o,
    input logic [NUM_PORTS-1:0] wr_req_valid_i,
    input wr_piece_t [NUM_PORTS-1:0] wr_req_i,
    output logic [NUM_PORTS-1:0] wr_gnt_o,
    input logic ecc_en_i,
    input logic zero_valid_i,
    input dram_addr_t zero_addr_i,
    output logic zero_gnt_o,
    input logic intake_block_i,
    input logic rdq_ok_i,
    input logic wrq_ok_i,
    input logic rb_line_ok_i,
    input logic [RB_IDX_W-1:0] rb_free_line_i,
    input logic [NUM_PORTS-1:0] rb_quota_ok_i,
    output logic rb_alloc_o,
    output logic [PORT_W-1:0] rb_alloc_port_o,
    input logic reserve_ok_i,
    input logic [RB_IDX_W-1:0] reserve_line_i,
    output logic reserve_alloc_o,
    output logic ins_valid_o,
    output ins_req_t ins_o,
    output logic ins_fill_o,
    output logic [PIECE_BYTES-1:0] ins_need_o,
    output logic fast_valid_o,
    output dram_addr_t fast_addr_o
);

  // requesters 0 .. NUM_PORTS-1 are read streams, the rest write streams
  localparam int unsigned NUM_REQ = 2 * NUM_PORTS;
  localparam int unsigned LEVEL_W = AXI_QOS_W + 1;
  localparam int unsigned WAIT_W = $bits(port_cfg_i[0].age_limit);
  localparam logic [CHAN_W-1:0] CHAN_ID = CHAN_W'(CHANNEL_INDEX);

  logic [NUM_REQ-1:0] present;
  logic [NUM_REQ-1:0] eligible;
  logic [NUM_PORTS-1:0] partial;
  logic [NUM_PORTS-1:0] fill_room;
  logic [NUM_PORTS-1:0][PIECE_BYTES-1:0] wr_need;
  logic [PIECE_BYTES-1:0] wr_need_win;
  logic [PIECE_BYTES-1:0] ins_need_d, ins_need_q;
  logic [NUM_REQ-1:0] aged_d, aged_q;
  logic [NUM_REQ-1:0][WAIT_W-1:0] limit;
  logic [NUM_REQ-1:0][LEVEL_W-1:0] level;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] beaten_by;
  logic [NUM_REQ-1:0] outranked;
  logic [NUM_REQ-1:0] top;
  logic [NUM_REQ-1:0] first;
  logic [NUM_REQ-1:0] gnt;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] aged_before_d, aged_before_q;
  logic [NUM_REQ-1:0][WAIT_W-1:0] wait_d, wait_q;

  logic rd_won;
  logic wr_won;
  logic [PORT_W-1:0] win_port;
  // the channel field of the winner is known
  /* verilator lint_off UNUSEDSIGNAL */
  rd_piece_t rd_win;
  wr_piece_t wr_win;
  /* verilator lint_on UNUSEDSIGNAL */
  ins_req_t ins_d, ins_q;
  logic ins_valid_q;
  logic ins_fill_d, ins_fill_q;

  // requests of this channel and their gates
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stream
    assign present[p] = rd_req_valid_i[p] && (rd_req_i[p].chan == CHAN_ID);
    assign present[NUM_PORTS+p] = wr_req_valid_i[p] && (wr_req_i[p].chan == CHAN_ID);

    // A write that writes a word in part also makes a fill read, so with ecc on it needs a
    // reserve line and a read entry too. The word compare runs beside the channel compare.
    logic [ECC_WORDS-1:0] word_part;
    for (genvar w = 0; w < ECC_WORDS; w++) begin : g_word
      assign word_part[w] = (|wr_req_i[p].mask[w*8+:8]) && !(&wr_req_i[p].mask[w*8+:8]);
    end
    assign partial[p]   = ecc_en_i && (|word_part);
    assign fill_room[p] = !partial[p] || (rdq_ok_i && reserve_ok_i);

    // the bytes that a fill reads, which the queues compare in place of the mask
    logic [PIECE_BYTES-1:0] part_bytes;
    for (genvar b = 0; b < PIECE_BYTES; b++) begin : g_byte
      assign part_bytes[b] = word_part[b/8];
    end
    assign wr_need[p] = partial[p] ? (part_bytes & ~wr_req_i[p].mask) : wr_req_i[p].mask;

    assign eligible[p] = present[p] && !intake_block_i && rdq_ok_i && rb_line_ok_i &&
        rb_quota_ok_i[p];
    assign eligible[NUM_PORTS+p] = present[NUM_PORTS+p] && !intake_block_i && wrq_ok_i &&
        fill_room[p];

    assign limit[p] = port_cfg_i[p].age_limit;
    assign limit[NUM_PORTS+p] = port_cfg_i[p].age_limit;

    // every aged stream ranks above any qos and equal to the other aged ones
    assign level[p] = aged_q[p] ? {1'b1, {AXI_QOS_W{1'b0}}} : {1'b0, rd_req_i[p].qos};
    assign level[NUM_PORTS+p] = aged_q[NUM_PORTS+p] ? {1'b1, {AXI_QOS_W{1'b0}}} :
        {1'b0, wr_req_i[p].qos};
  end

  // One flat comparison of every pair keeps the rank to a single level of
  // compare and reduce before the round robin.
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_rank
    for (genvar s = 0; s < NUM_REQ; s++) begin : g_pair
      assign beaten_by[r][s] = eligible[s] && (level[s] > level[r]);
    end
    assign outranked[r] = |beaten_by[r];
  end

  assign top = eligible & ~outranked;

  // Aged streams go in the order in which they aged, so a stream that is not eligible in
  // some cycles cannot be passed again and again by one that ages anew after each grant.
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_first
    assign first[r] = top[r] && ((top & aged_before_q[r]) == '0);
  end

  // round robin among equals
  ydm_rr_arb #(
      .N(NUM_REQ)
  ) u_rr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (first),
      .advance_i(1'b1),
      .gnt_o    (gnt),
      // the one-hot grant is all that is needed
      /* verilator lint_off PINCONNECTEMPTY */
      .gnt_idx_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rd_gnt_o = gnt[NUM_PORTS-1:0];
  assign wr_gnt_o = gnt[NUM_REQ-1:NUM_PORTS];
  assign rd_won   = |rd_gnt_o;
  assign wr_won   = |wr_gnt_o;

  // winner, and-or selects reduced as trees
  for (genvar b = 0; b < $bits(rd_piece_t); b++) begin : g_rd_bit
    logic [NUM_PORTS-1:0] column;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign column[p] = rd_gnt_o[p] && rd_req_i[p][b];
    end
    assign rd_win[b] = |column;
  end

  for (genvar b = 0; b < $bits(wr_piece_t); b++) begin : g_wr_bit
    logic [NUM_PORTS-1:0] column;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign column[p] = wr_gnt_o[p] && wr_req_i[p][b];
    end
    assign wr_win[b] = |column;
  end

  for (genvar b = 0; b < PIECE_BYTES; b++) begin : g_need_bit
    logic [NUM_PORTS-1:0] column;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign column[p] = wr_gnt_o[p] && wr_need[p][b];
    end
    assign wr_need_win[b] = |column;
  end

  for (genvar b = 0; b < PORT_W; b++) begin : g_port_bit
    logic [NUM_PORTS-1:0] column;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign column[p] = (rd_gnt_o[p] || wr_gnt_o[p]) && ((p >> b) & 1) == 1;
    end
    assign win_port[b] = |column;
  end

  assign rb_alloc_o = rd_won;
  assign rb_alloc_port_o = win_port;
  assign reserve_alloc_o = |(wr_gnt_o & partial);

  // zero fill piece, granted only while the port streams are blocked
  ins_req_t zero_ins;

  assign zero_gnt_o = zero_valid_i && wrq_ok_i;

  always_comb begin
    zero_ins = '0;
    zero_ins.is_write = 1'b1;
    zero_ins.addr = zero_addr_i;
    zero_ins.mask = '1;
  end

  // registered grant
  always_comb begin
    ins_d          = '0;
    ins_d.is_write = wr_won;
    ins_d.port     = win_port;
    ins_fill_d     = reserve_alloc_o;
    ins_need_d     = wr_won ? wr_need_win : rd_win.need;
    if (wr_won) begin
      ins_d.addr = wr_win.addr;
      ins_d.mask = wr_win.mask;
      ins_d.qos  = wr_win.qos;
      if (reserve_alloc_o) begin
        ins_d.line = reserve_line_i;
      end
    end else begin
      ins_d.addr = rd_win.addr;
      ins_d.mask = rd_win.need;
      ins_d.ptag = rd_win.ptag;
      ins_d.line = rb_free_line_i;
      ins_d.qos  = rd_win.qos;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_valid_q <= 1'b0;
      ins_q       <= '0;
      ins_fill_q  <= 1'b0;
      ins_need_q  <= '0;
    end else begin
      ins_valid_q <= rd_won || wr_won;
      ins_fill_q  <= ins_fill_d;
      if (rd_won || wr_won) begin
        ins_q      <= ins_d;
        ins_need_q <= ins_need_d;
      end
      if (zero_gnt_o) begin
        ins_valid_q <= 1'b1;
        ins_q       <= zero_ins;
        ins_need_q  <= zero_ins.mask;
      end
    end
  end

  assign ins_valid_o = ins_valid_q;
  assign ins_o = ins_q;
  assign ins_fill_o = ins_fill_q;
  assign ins_need_o = ins_need_q;

  // The fast activate is taken from the registered grant. Arbitration and the
  // scheduler's slot packing do not fit in one cycle together.
  assign fast_valid_o = ins_valid_q && !ins_q.is_write;
  assign fast_addr_o = ins_q.addr;

  // Waiting time of each stream. The aged bit is registered from the next
  // count, and the compare with the limit runs beside the arbitration.
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!present[r] || gnt[r]) begin
        wait_d[r] = '0;
      end else if (wait_q[r] != '1) begin
        wait_d[r] = wait_q[r] + 1'b1;
      end else begin
        wait_d[r] = wait_q[r];
      end
      aged_d[r] = present[r] && !gnt[r] && (limit[r] != '0) &&
          ((wait_q[r] == '1) || ((wait_q[r] + 1'b1) >= limit[r]));
    end
  end

  // aged_before_q[r][s] is set when stream s aged in an earlier cycle than r and both still are
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int s = 0; s < NUM_REQ; s++) begin
        aged_before_d[r][s] = aged_d[r] && aged_d[s] && aged_q[s] &&
            (!aged_q[r] || aged_before_q[r][s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= '0;
      aged_q        <= '0;
      aged_before_q <= '0;
    end else begin
      wait_q        <= wait_d;
      aged_q        <= aged_d;
      aged_before_q <= aged_before_d;
    end
  end

  // checks
  `YDM_ASSERT_INIT(num_ports_a, NUM_PORTS >= 1 && NUM_PORTS <= MAX_PORTS)
  `YDM_ASSERT(gnt_onehot_a, $onehot0({rd_gnt_o, wr_gnt_o}))
  `YDM_ASSERT(gnt_blocked_a, intake_block_i |-> !(rd_won || wr_won))
  `YDM_ASSERT(rd_gnt_room_a, rd_won |-> rdq_ok_i && rb_line_ok_i)
  `YDM_ASSERT(wr_gnt_room_a, wr_won |-> wrq_ok_i)
  `YDM_ASSERT(fill_gnt_room_a, reserve_alloc_o |-> rdq_ok_i && reserve_ok_i && wr_won)
  `YDM_ASSERT(off_no_fill_a, !ecc_en_i |-> !reserve_alloc_o && !ins_fill_o)
  `YDM_ASSERT(fill_is_write_a, ins_fill_o |-> ins_valid_o && ins_o.is_write)
  `YDM_ASSERT(need_is_mask_a, ins_valid_o && !ins_fill_o |-> ins_need_o == ins_o.mask)
  `YDM_ASSERT(fill_need_a, ins_fill_o |-> (ins_need_o & ins_o.mask) == '0 && ins_need_o != '0)
  `YDM_ASSERT(rd_gnt_quota_a, (rd_gnt_o & ~rb_quota_ok_i) == '0)
  `YDM_ASSERT(rd_gnt_valid_a, (rd_gnt_o & ~present[NUM_PORTS-1:0]) == '0)
  `YDM_ASSERT(wr_gnt_valid_a, (wr_gnt_o & ~present[NUM_REQ-1:NUM_PORTS]) == '0)
  `YDM_ASSERT(gnt_progress_a, (|eligible) |-> (|gnt))
  `YDM_ASSERT(zero_alone_a, zero_valid_i |-> !(rd_won || wr_won))
  `YDM_ASSERT_KNOWN(gnt_known_a, {rd_gnt_o, wr_gnt_o})
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_aged_order
    `YDM_ASSERT(aged_first_a, gnt[r] |-> ((top & aged_before_q[r]) == '0))
    for (genvar s = r + 1; s < NUM_REQ; s++) begin : g_pair
      `YDM_ASSERT(aged_order_a, !(aged_before_q[r][s] && aged_before_q[s][r]))
    end
  end

endmodule
