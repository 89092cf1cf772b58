`include "ydm_assert.svh"

module ydm_wrdata
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    // only the ratio is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_set_t tset_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wr_line_t [NUM_PORTS-1:0] wr_line_i,
    input logic ins_s1_valid_i,
    input logic [PORT_W-1:0] ins_s1_port_i,
    input logic ins_s1_zero_i,
    input logic wb_we_i,
    input logic [WRQ_W-1:0] wb_slot_i,
    input slot_cmd_t [1:0] slot_i,
    input logic ecc_en_i,
    input ecc_slot_t [1:0] ecc_slot_i,
    input ecc_wr_t ecc_wr_i,
    output wr_line_t stage_line_o,
    input logic wd_start_i,
    output logic phy_wrdata_valid_o,
    output logic [PHY_DATA_W-1:0] phy_wrdata_o,
    output logic [PHY_MASK_W-1:0] phy_wrmask_o,
    input logic fwd_req_valid_i,
    input logic [WRQ_W-1:0] fwd_req_slot_i,
    input rb_owner_t fwd_req_owner_i,
    input logic [ECC_WORDS-1:0] fwd_req_need_i,
    output logic fwd_req_ready_o,
    output logic fwd_done_o,
    output logic [WRQ_W-1:0] fwd_done_slot_o,
    output logic fwd_fill_valid_o,
    output rb_owner_t fwd_fill_owner_o,
    output logic [PIECE_W-1:0] fwd_fill_data_o,
    output logic [ECC_WORDS-1:0] fwd_fill_poison_o,
    input logic fwd_fill_ready_i,
    input logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0] poison_i,
    input logic merge_rd_req_i,
    input logic [WRQ_W-1:0] merge_rd_slot_i,
    output logic merge_rd_gnt_o,
    output wr_line_t merge_rd_data_o,
    input logic merge_wr_req_i,
    input logic [WRQ_W-1:0] merge_wr_slot_i,
    input wr_line_t merge_wr_line_i,
    output logic merge_wr_gnt_o
);

  localparam int unsigned LINE_W = $bits(wr_line_t);

  // Writes issue at most once every two cycles and WL is below 64, so at most
  // 32 pieces wait between the write command and their data.
  localparam int unsigned FLIGHT_DEPTH = 32;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned FWD_DEPTH = 4;
  localparam int unsigned BEAT_W = 3;

  typedef struct packed {
    logic [WRQ_W-1:0]     slot;
    rb_owner_t            owner;
    logic [ECC_WORDS-1:0] need;
  } fwd_req_t;

  // insertion stage 2
  wr_line_t stage_q;
  logic stage_valid_q;

  // write data buffer
  logic wr_fetch;
  logic [WRQ_W-1:0] wr_fetch_slot;
  logic check_fetch;
  logic check_fetch_q;
  wr_line_t check_line_q;
  wr_line_t fetched_line;
  logic fwd_read;
  logic buffer_re;
  logic [WRQ_W-1:0] buffer_raddr;
  wr_line_t buffer_rdata;
  logic fetch_q;

  // in-flight queue
  logic [FLIGHT_W:0] flight_wptr_q, flight_rptr_q;
  logic flight_empty;
  logic flight_full;
  logic flight_push;
  logic flight_read;
  logic flight_read_q;
  wr_line_t flight_rdata;
  logic bypass;
  logic out_push;
  wr_line_t out_data_in;
  wr_line_t out_head;
  logic out_full;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_room;

  // serializer
  logic active_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] last_beat;
  wr_line_t burst_q;
  wr_line_t beat_src;
  wr_line_t beat_rest;

  // forward engine
  fwd_req_t fwd_head;
  logic fwd_empty;
  logic fwd_full;
  logic fwd_read_q;
  logic fwd_hold_q;
  // the need of the copy in progress is used when its slot is read
  /* verilator lint_off UNUSEDSIGNAL */
  fwd_req_t fwd_cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PIECE_W-1:0] fwd_data_q;
  logic fwd_accept;
  logic [ECC_WORDS-1:0] fwd_poison_q;
  logic fwd_done_q;
  logic [WRQ_W-1:0] fwd_done_slot_q;

  // insertion stage 2, a piece of the zero fill takes no staging line
  localparam wr_line_t ZERO_LINE = '{data: '0, strb: '1};

  always_ff @(posedge clk_i) begin
    if (ins_s1_valid_i) begin
      stage_q <= ins_s1_zero_i ? ZERO_LINE : wr_line_i[ins_s1_port_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= ins_s1_valid_i;
    end
  end

  assign stage_line_o = stage_q;

  // write command fetch, at most one write per cycle
  // A check WR takes its payload from the slots and does not read the buffer.
  always_comb begin
    wr_fetch = 1'b0;
    wr_fetch_slot = '0;
    check_fetch = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (slot_i[k].cmd.valid && (slot_i[k].cmd.cmd == CMD_WR)) begin
        if (ecc_en_i && ecc_slot_i[k].check) begin
          check_fetch = 1'b1;
        end else begin
          wr_fetch = 1'b1;
          wr_fetch_slot |= WRQ_W'(slot_i[k].slot);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fetch_q <= 1'b0;
    end else begin
      check_fetch_q <= check_fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_fetch) begin
      check_line_q.data <= ecc_wr_i.data;
      check_line_q.strb <= ecc_wr_i.enable;
    end
  end

  // with ecc on a data WR writes every word it touches whole
  always_comb begin
    fetched_line = buffer_rdata;
    if (check_fetch_q) begin
      fetched_line = check_line_q;
    end else if (ecc_en_i) begin
      for (int w = 0; w < ECC_WORDS; w++) begin
        fetched_line.strb[w*ECC_WORDS+:ECC_WORDS] = {ECC_WORDS{
            |buffer_rdata.strb[w*ECC_WORDS+:ECC_WORDS]}};
      end
    end
  end

  // Forwards and merge reads take the read port in cycles without a write fetch, a merge
  // first because at most one is in progress. Merge writes take the write port in cycles
  // without an insertion write.
  logic buffer_we;
  logic [WRQ_W-1:0] buffer_waddr;
  wr_line_t buffer_wdata;

  assign merge_rd_gnt_o = merge_rd_req_i && !wr_fetch;
  assign fwd_read = !fwd_empty && !wr_fetch && !fwd_read_q && !fwd_hold_q && !merge_rd_req_i;
  assign buffer_re = wr_fetch || fwd_read || merge_rd_gnt_o;
  assign buffer_raddr = wr_fetch ? wr_fetch_slot : (merge_rd_req_i ? merge_rd_slot_i :
      fwd_head.slot);
  assign merge_rd_data_o = buffer_rdata;

  assign merge_wr_gnt_o = merge_wr_req_i && !wb_we_i;
  assign buffer_we = wb_we_i || merge_wr_gnt_o;
  assign buffer_waddr = wb_we_i ? wb_slot_i : merge_wr_slot_i;
  assign buffer_wdata = wb_we_i ? stage_q : merge_wr_line_i;

  ydm_ram_1r1w #(
      .DEPTH(WRQ_DEPTH),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buffer_we),
      .waddr_i(buffer_waddr),
      .wdata_i(buffer_wdata),
      .re_i   (buffer_re),
      .raddr_i(buffer_raddr),
      .rdata_o(buffer_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= wr_fetch || check_fetch;
    end
  end

  // In-flight queue: a ram with a two-entry flop queue in front. A fetched
  // piece goes straight to the flop queue when nothing older waits in the ram,
  // so a WL of two cycles is enough.
  assign flight_empty = (flight_wptr_q == flight_rptr_q);
  assign flight_full = (flight_wptr_q[FLIGHT_W] != flight_rptr_q[FLIGHT_W]) &&
      (flight_wptr_q[FLIGHT_W-1:0] == flight_rptr_q[FLIGHT_W-1:0]);
  assign bypass = fetch_q && flight_empty && !flight_read_q && (!out_full || wd_start_i);
  assign flight_push = fetch_q && !bypass;
  assign out_push = flight_read_q || bypass;
  assign out_data_in = flight_read_q ? flight_rdata : fetched_line;

  // a ram read is issued only when its data will find room next cycle
  always_comb begin
    unique case (out_count)
      OUT_COUNT_W'(0): out_room = 1'b1;
      OUT_COUNT_W'(1): out_room = !out_push || wd_start_i;
      default: out_room = wd_start_i && !out_push;
    endcase
  end

  assign flight_read = !flight_empty && out_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_wptr_q <= '0;
      flight_rptr_q <= '0;
      flight_read_q <= 1'b0;
    end else begin
      flight_read_q <= flight_read;
      if (flight_push) begin
        flight_wptr_q <= flight_wptr_q + 1'b1;
      end
      if (flight_read) begin
        flight_rptr_q <= flight_rptr_q + 1'b1;
      end
    end
  end

  ydm_ram_1r1w #(
      .DEPTH(FLIGHT_DEPTH),
      .WIDTH(LINE_W)
  ) u_flight (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (flight_push),
      .waddr_i(flight_wptr_q[FLIGHT_W-1:0]),
      .wdata_i(fetched_line),
      .re_i   (flight_read),
      .raddr_i(flight_rptr_q[FLIGHT_W-1:0]),
      .rdata_o(flight_rdata)
  );

  ydm_fifo #(
      .data_t(wr_line_t),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (out_push),
      .data_i (out_data_in),
      .full_o (out_full),
      .pop_i  (wd_start_i),
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  // serializer, the first beat leaves in the start cycle
  assign last_beat = BEAT_W'(burst_cycles(tset_i.ratio) - 1'b1);
  assign beat_src  = wd_start_i ? out_head : burst_q;

  always_comb begin
    phy_wrdata_o = '0;
    phy_wrmask_o = '1;
    beat_rest = '0;
    unique case (tset_i.ratio)
      RATIO_16: begin
        phy_wrdata_o   = beat_src.data[255:0];
        phy_wrmask_o   = ~beat_src.strb[31:0];
        beat_rest.data = beat_src.data >> 256;
        beat_rest.strb = beat_src.strb >> 32;
      end
      RATIO_8: begin
        phy_wrdata_o[127:0] = beat_src.data[127:0];
        phy_wrmask_o[15:0] = ~beat_src.strb[15:0];
        beat_rest.data = beat_src.data >> 128;
        beat_rest.strb = beat_src.strb >> 16;
      end
      default: begin
        phy_wrdata_o[63:0] = beat_src.data[63:0];
        phy_wrmask_o[7:0] = ~beat_src.strb[7:0];
        beat_rest.data = beat_src.data >> 64;
        beat_rest.strb = beat_src.strb >> 8;
      end
    endcase
  end

  assign phy_wrdata_valid_o = wd_start_i || active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (wd_start_i) begin
      active_q <= 1'b1;
      beat_q   <= BEAT_W'(1);
    end else if (active_q) begin
      active_q <= (beat_q != last_beat);
      beat_q   <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wd_start_i || active_q) begin
      burst_q <= beat_rest;
    end
  end

  // forward requests
  ydm_fifo #(
      .data_t(fwd_req_t),
      .DEPTH (FWD_DEPTH)
  ) u_fwd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (fwd_req_valid_i && !fwd_full),
      .data_i ({fwd_req_slot_i, fwd_req_owner_i, fwd_req_need_i}),
      .full_o (fwd_full),
      .pop_i  (fwd_read),
      .data_o (fwd_head),
      .empty_o(fwd_empty),
      // the depth is only compared with full
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fwd_req_ready_o = !fwd_full;

  // The copy is offered straight from the buffer output and held in a flop
  // only while the return buffer is busy with dram data.
  assign fwd_fill_valid_o = fwd_read_q || fwd_hold_q;
  assign fwd_fill_owner_o = fwd_cur_q.owner;
  assign fwd_fill_data_o = fwd_hold_q ? fwd_data_q : buffer_rdata.data;
  assign fwd_fill_poison_o = fwd_poison_q;
  assign fwd_accept = fwd_fill_valid_o && fwd_fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_read_q      <= 1'b0;
      fwd_hold_q      <= 1'b0;
      fwd_cur_q       <= '0;
      fwd_poison_q    <= '0;
      fwd_done_q      <= 1'b0;
      fwd_done_slot_q <= '0;
    end else begin
      fwd_read_q <= fwd_read;
      fwd_hold_q <= fwd_fill_valid_o && !fwd_fill_ready_i;
      fwd_done_q <= fwd_accept;
      if (fwd_read) begin
        fwd_cur_q    <= fwd_head;
        fwd_poison_q <= poison_i[fwd_head.slot] & fwd_head.need;
      end
      if (fwd_accept) begin
        fwd_done_slot_q <= fwd_cur_q.slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_read_q) begin
      fwd_data_q <= buffer_rdata.data;
    end
  end

  assign fwd_done_o = fwd_done_q;
  assign fwd_done_slot_o = fwd_done_slot_q;

  // checks
  logic [1:0] wr_on_slot;
  assign wr_on_slot[0] = slot_i[0].cmd.valid && (slot_i[0].cmd.cmd == CMD_WR);
  assign wr_on_slot[1] = slot_i[1].cmd.valid && (slot_i[1].cmd.cmd == CMD_WR);

  logic check_on_slot;

  assign check_on_slot = (wr_on_slot[0] && ecc_slot_i[0].check)
      || (wr_on_slot[1] && ecc_slot_i[1].check);

  `YDM_ASSERT_INIT(depth_valid_a, WRQ_DEPTH >= 2)
  `YDM_ASSERT(one_wr_per_cycle_a, !(&wr_on_slot))
  `YDM_ASSERT(start_with_data_a, wd_start_i |-> !out_empty)
  `YDM_ASSERT(start_after_burst_a, wd_start_i |-> !active_q)
  `YDM_ASSERT(flight_overflow_a, flight_push |-> !flight_full)
  `YDM_ASSERT(out_overflow_a, out_push |-> (!out_full || wd_start_i))
  `YDM_ASSERT(buffer_rw_slot_a, !(buffer_re && buffer_we && (buffer_raddr == buffer_waddr)))
  if (2 ** WRQ_W > WRQ_DEPTH) begin : g_slot_check
    `YDM_ASSERT(buffer_slot_range_a, wb_we_i |-> (wb_slot_i < WRQ_W'(WRQ_DEPTH)))
    `YDM_ASSERT(fwd_slot_range_a, fwd_read |-> (fwd_head.slot < WRQ_W'(WRQ_DEPTH)))
  end
  `YDM_ASSERT(merge_rd_after_fetch_a, merge_rd_gnt_o |-> !wr_fetch && !fwd_read)
  `YDM_ASSERT(merge_wr_slot_a, merge_wr_gnt_o |-> !wb_we_i)
  `YDM_ASSERT(buffer_write_staged_a, wb_we_i |-> stage_valid_q)
  `YDM_ASSERT(fwd_fill_stable_a,
              fwd_fill_valid_o && !fwd_fill_ready_i |=> fwd_fill_valid_o && $stable
              (fwd_fill_owner_o))
  `YDM_ASSERT_KNOWN(wrdata_valid_known_a, phy_wrdata_valid_o)
  `YDM_ASSERT(off_no_check_a, !ecc_en_i |-> !check_on_slot)

endmodule
