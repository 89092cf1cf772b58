`include "ydm_assert.svh"

module ydm_port
  import ydm_pkg::*;
  import ydm_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX   = 0,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input map_cfg_t map_cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // quota and age limit belong to the channel arbiters
    input port_cfg_t port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cfg_state_i,
    input logic intake_stop_i,
    input axi_ax_t aw_i,
    input logic awvalid_i,
    output logic awready_o,
    input axi_w_t w_i,
    input logic wvalid_i,
    output logic wready_o,
    output axi_b_t b_o,
    output logic bvalid_o,
    input logic bready_i,
    input axi_ax_t ar_i,
    input logic arvalid_i,
    output logic arready_o,
    output axi_r_t r_o,
    output logic rvalid_o,
    input logic rready_i,
    output logic rd_req_valid_o,
    output rd_piece_t rd_req_o,
    input logic rd_gnt_i,
    output logic wr_req_valid_o,
    output wr_piece_t wr_req_o,
    input logic wr_gnt_i,
    output wr_line_t wr_line_o,
    input logic [NUM_CHANNELS-1:0] rb_fill_valid_i,
    input rb_owner_t [NUM_CHANNELS-1:0] rb_fill_i,
    input logic [NUM_CHANNELS-1:0] rb_fill_error_i,
    input logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rb_fill_data_i,
    output logic [NUM_CHANNELS-1:0] rb_rd_req_o,
    output logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rb_rd_line_o,
    input logic [NUM_CHANNELS-1:0] rb_rd_gnt_i,
    input logic [NUM_CHANNELS-1:0] rb_rd_valid_i,
    input logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rb_rd_data_i,
    output logic [NUM_CHANNELS-1:0] rb_free_o,
    output logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rb_free_line_o,
    output logic idle_o
);

  localparam int unsigned AX_DEPTH = 4;
  localparam int unsigned AX_COUNT_W = $clog2(AX_DEPTH + 1);
  localparam logic [AX_COUNT_W-1:0] AX_FULL = AX_COUNT_W'(AX_DEPTH);

  // read burst queue
  axi_ax_t ar_head;
  logic ar_empty;
  logic ar_full;
  logic ar_push;
  logic ar_pop;
  logic ar_store;
  logic ar_take;
  axi_ax_t rd_burst;
  logic rd_burst_valid;
  logic [AX_COUNT_W-1:0] ar_count;
  logic [AX_COUNT_W-1:0] ar_count_next;
  logic ar_ready_q;

  assign arready_o = ar_ready_q && !cfg_state_i && !intake_stop_i;
  assign ar_push = arvalid_i && arready_o;

  // An AR that finds the queue empty goes straight to the splitter and is
  // stored only when it is not split completely in that cycle. This takes the
  // queue cycle out of the idle-read latency.
  assign rd_burst = ar_empty ? ar_i : ar_head;
  assign rd_burst_valid = !ar_empty || ar_push;
  assign ar_store = ar_push && !(ar_empty && ar_pop);
  assign ar_take = ar_pop && !ar_empty;

  ydm_fifo #(
      .data_t(axi_ax_t),
      .DEPTH (AX_DEPTH)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (ar_store),
      .data_i (ar_i),
      .full_o (ar_full),
      .pop_i  (ar_take),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o(ar_count)
  );

  // ready comes from a flop, so nothing is taken during or straight out of reset
  assign ar_count_next = ar_count + AX_COUNT_W'(ar_store) - AX_COUNT_W'(ar_take);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
    end else begin
      ar_ready_q <= ar_count_next != AX_FULL;
    end
  end

  // read splitter, map and tags
  logic rd_piece_valid;
  logic rd_piece_ready;
  logic [PIECE_ADDR_W-1:0] rd_piece_addr;
  logic [PIECE_BYTES-1:0] rd_need;
  /* verilator lint_off UNUSEDSIGNAL */
  // read beats carry every lane, so the first lane is not needed
  piece_walk_t rd_walk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHAN_W-1:0] rd_chan;
  dram_addr_t rd_dram;
  logic rd_oor;
  logic rd_local;
  logic rd_advance;
  rd_walk_t rd_tag_walk;
  logic [PTAG_W-1:0] rd_tag;
  logic tag_ready;

  ydm_port_split u_rd_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ax_i         (rd_burst),
      .ax_valid_i   (rd_burst_valid),
      .ax_pop_o     (ar_pop),
      .piece_valid_o(rd_piece_valid),
      .piece_ready_i(rd_piece_ready),
      .piece_addr_o (rd_piece_addr),
      .need_o       (rd_need),
      .walk_o       (rd_walk)
  );

  ydm_addr_map #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rd_map (
      .map_cfg_i     (map_cfg_i),
      .addr_i        ({rd_piece_addr, PIECE_OFS_W'(0)}),
      .chan_o        (rd_chan),
      .addr_o        (rd_dram),
      .out_of_range_o(rd_oor)
  );

  // error and out-of-range pieces only take a tag
  logic rd_head_ready;
  rd_piece_t rd_piece;

  assign rd_local = rd_walk.error || rd_oor;
  assign rd_piece_ready = tag_ready && (rd_local || rd_head_ready);
  assign rd_advance = rd_piece_valid && rd_piece_ready;

  always_comb begin
    rd_tag_walk.id = rd_burst.id;
    rd_tag_walk.resp = rd_walk.error ? RESP_SLVERR : rd_oor ? RESP_DECERR : RESP_OKAY;
    rd_tag_walk.zero = rd_local;
    rd_tag_walk.offset = rd_walk.offset;
    rd_tag_walk.size = rd_walk.size;
    rd_tag_walk.wrap_mask = rd_walk.wrap_mask;
    rd_tag_walk.beats_m1 = rd_walk.beats_m1;
    rd_tag_walk.last = rd_walk.last;
  end

  always_comb begin
    rd_piece.chan = rd_chan;
    rd_piece.addr = rd_dram;
    rd_piece.need = rd_need;
    rd_piece.ptag = rd_tag;
    rd_piece.qos  = rd_burst.qos;
  end

  // Head of the read stream, with a skid register so that the splitter's ready
  // never waits for a channel's grant.
  ydm_skid #(
      .data_t(rd_piece_t)
  ) u_rd_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_piece_valid && tag_ready && !rd_local),
      .ready_o(rd_head_ready),
      .data_i (rd_piece),
      .valid_o(rd_req_valid_o),
      .ready_i(rd_gnt_i),
      .data_o (rd_req_o)
  );

  // tags and r sequencer
  logic ct_valid;
  logic [NUM_CHANNELS-1:0] ct_sel;
  logic [RB_IDX_W-1:0] ct_line;
  logic [PTAG_W-1:0] ct_tag;
  rd_walk_t ct_walk;
  logic ct_take;
  logic pick_valid;
  logic [PTAG_W-1:0] pick_tag;
  logic [CHAN_W-1:0] pick_chan;
  logic [RB_IDX_W-1:0] pick_line;
  rd_walk_t pick_walk;
  logic pick_take;
  logic beat_valid;
  logic [PTAG_W-1:0] beat_tag;
  logic retire;
  logic [PTAG_W-1:0] retire_tag;
  logic tags_busy;
  logic rseq_busy;

  ydm_port_tags #(
      .PORT_INDEX  (PORT_INDEX),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interleave_dis_i(port_cfg_i.interleave_dis),
      .alloc_ready_o   (tag_ready),
      .alloc_i         (rd_advance),
      .alloc_walk_i    (rd_tag_walk),
      .alloc_tag_o     (rd_tag),
      .rb_fill_valid_i (rb_fill_valid_i),
      .rb_fill_i       (rb_fill_i),
      .rb_fill_error_i (rb_fill_error_i),
      .ct_valid_o      (ct_valid),
      .ct_sel_o        (ct_sel),
      .ct_line_o       (ct_line),
      .ct_tag_o        (ct_tag),
      .ct_walk_o       (ct_walk),
      .ct_take_i       (ct_take),
      .pick_valid_o    (pick_valid),
      .pick_tag_o      (pick_tag),
      .pick_chan_o     (pick_chan),
      .pick_line_o     (pick_line),
      .pick_walk_o     (pick_walk),
      .pick_take_i     (pick_take),
      .beat_valid_i    (beat_valid),
      .beat_tag_i      (beat_tag),
      .retire_i        (retire),
      .retire_tag_i    (retire_tag),
      .busy_o          (tags_busy)
  );

  ydm_port_rseq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rseq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pick_valid_i  (pick_valid),
      .pick_tag_i    (pick_tag),
      .pick_chan_i   (pick_chan),
      .pick_line_i   (pick_line),
      .pick_walk_i   (pick_walk),
      .pick_take_o   (pick_take),
      .rb_rd_req_o   (rb_rd_req_o),
      .rb_rd_line_o  (rb_rd_line_o),
      .rb_rd_gnt_i   (rb_rd_gnt_i),
      .rb_rd_valid_i (rb_rd_valid_i),
      .rb_rd_data_i  (rb_rd_data_i),
      .ct_valid_i    (ct_valid),
      .ct_sel_i      (ct_sel),
      .ct_line_i     (ct_line),
      .ct_tag_i      (ct_tag),
      .ct_walk_i     (ct_walk),
      .rb_fill_data_i(rb_fill_data_i),
      .ct_take_o     (ct_take),
      .rb_free_o     (rb_free_o),
      .rb_free_line_o(rb_free_line_o),
      .r_o           (r_o),
      .rvalid_o      (rvalid_o),
      .rready_i      (rready_i),
      .beat_valid_o  (beat_valid),
      .beat_tag_o    (beat_tag),
      .retire_o      (retire),
      .retire_tag_o  (retire_tag),
      .busy_o        (rseq_busy)
  );

  // write burst queue
  axi_ax_t aw_head;
  logic aw_empty;
  logic aw_full;
  logic aw_push;
  logic aw_pop;
  logic [AX_COUNT_W-1:0] aw_count;
  logic [AX_COUNT_W-1:0] aw_count_next;
  logic aw_ready_q;

  assign awready_o = aw_ready_q && !cfg_state_i && !intake_stop_i;
  assign aw_push   = awvalid_i && awready_o;

  ydm_fifo #(
      .data_t(axi_ax_t),
      .DEPTH (AX_DEPTH)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (aw_push),
      .data_i (aw_i),
      .full_o (aw_full),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o(aw_count)
  );

  assign aw_count_next = aw_count + AX_COUNT_W'(aw_push) - AX_COUNT_W'(aw_pop);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
    end else begin
      aw_ready_q <= aw_count_next != AX_FULL;
    end
  end

  // write splitter and map
  logic wr_piece_valid;
  logic wr_piece_ready;
  logic [PIECE_ADDR_W-1:0] wr_piece_addr;
  piece_walk_t wr_walk;
  logic [CHAN_W-1:0] wr_chan;
  dram_addr_t wr_dram;
  logic wr_oor;
  wr_desc_t wr_desc;

  ydm_port_split u_wr_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ax_i         (aw_head),
      .ax_valid_i   (!aw_empty),
      .ax_pop_o     (aw_pop),
      .piece_valid_o(wr_piece_valid),
      .piece_ready_i(wr_piece_ready),
      .piece_addr_o (wr_piece_addr),
      /* verilator lint_off PINCONNECTEMPTY */
      // write pieces take their mask from the strobes
      .need_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .walk_o       (wr_walk)
  );

  ydm_addr_map #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_wr_map (
      .map_cfg_i     (map_cfg_i),
      .addr_i        ({wr_piece_addr, PIECE_OFS_W'(0)}),
      .chan_o        (wr_chan),
      .addr_o        (wr_dram),
      .out_of_range_o(wr_oor)
  );

  always_comb begin
    wr_desc.chan = wr_chan;
    wr_desc.addr = wr_dram;
    wr_desc.qos = aw_head.qos;
    wr_desc.id = aw_head.id;
    wr_desc.drop = wr_walk.error || wr_oor;
    wr_desc.resp = wr_walk.error ? RESP_SLVERR : wr_oor ? RESP_DECERR : RESP_OKAY;
    wr_desc.last = wr_walk.last;
    wr_desc.offset = wr_walk.offset;
    wr_desc.size = wr_walk.size;
    wr_desc.wrap_mask = wr_walk.wrap_mask;
    wr_desc.beats_m1 = wr_walk.beats_m1;
    wr_desc.lane_lo = wr_walk.lane_lo;
  end

  // w staging and b
  logic b_room;
  logic wr_retire;
  logic [AXI_ID_W-1:0] wr_retire_id;
  axi_resp_e wr_retire_resp;
  logic wr_retire_last;
  logic wstage_busy;
  logic bresp_busy;

  ydm_port_wstage u_wstage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .piece_valid_i (wr_piece_valid),
      .piece_i       (wr_desc),
      .piece_ready_o (wr_piece_ready),
      .w_i           (w_i),
      .wvalid_i      (wvalid_i),
      .w_enable_i    (!cfg_state_i),
      .wready_o      (wready_o),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_gnt_i      (wr_gnt_i),
      .wr_line_o     (wr_line_o),
      .retire_o      (wr_retire),
      .retire_id_o   (wr_retire_id),
      .retire_resp_o (wr_retire_resp),
      .retire_last_o (wr_retire_last),
      .retire_room_i (b_room),
      .busy_o        (wstage_busy)
  );

  ydm_port_bresp u_bresp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .retire_i     (wr_retire),
      .retire_id_i  (wr_retire_id),
      .retire_resp_i(wr_retire_resp),
      .retire_last_i(wr_retire_last),
      .room_o       (b_room),
      .b_o          (b_o),
      .bvalid_o     (bvalid_o),
      .bready_i     (bready_i),
      .busy_o       (bresp_busy)
  );

  assign idle_o = ar_empty && aw_empty && !rd_req_valid_o && !tags_busy && !rseq_busy
      && !wstage_busy && !bresp_busy;

  // checks
  `YDM_ASSERT(ar_stable_a, arvalid_i && !arready_o |=> arvalid_i && $stable(ar_i))
  `YDM_ASSERT(aw_stable_a, awvalid_i && !awready_o |=> awvalid_i && $stable(aw_i))
  `YDM_ASSERT(w_stable_a, wvalid_i && !wready_o |=> wvalid_i && $stable(w_i))
  `YDM_ASSERT(rd_req_stable_a, rd_req_valid_o && !rd_gnt_i |=> rd_req_valid_o && $stable(rd_req_o))
  `YDM_ASSERT(rd_gnt_valid_a, rd_gnt_i |-> rd_req_valid_o)
  `YDM_ASSERT(ar_push_room_a, ar_store |-> !ar_full)
  `YDM_ASSERT(aw_push_room_a, aw_push |-> !aw_full)
  `YDM_ASSERT(cfg_state_ready_a, cfg_state_i |-> !arready_o && !awready_o && !wready_o)
  `YDM_ASSERT(head_in_range_a, rd_req_valid_o |-> 32'(rd_req_o.chan) < NUM_CHANNELS)
  `YDM_ASSERT(wr_head_in_range_a, wr_req_valid_o |-> 32'(wr_req_o.chan) < NUM_CHANNELS)
  `YDM_ASSERT_KNOWN(arready_known_a, arready_o)
  `YDM_ASSERT_KNOWN(awready_known_a, awready_o)
  `YDM_ASSERT_KNOWN(wready_known_a, wready_o)
  `YDM_ASSERT_KNOWN(rvalid_known_a, rvalid_o)
  `YDM_ASSERT_KNOWN(bvalid_known_a, bvalid_o)

`ifndef SYNTHESIS
  // R beats and RLAST counted against accepted bursts
  logic [31:0] ar_bursts_q;
  logic [31:0] ar_beats_q;
  logic [31:0] r_lasts_q;
  logic [31:0] r_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_bursts_q <= '0;
      ar_beats_q  <= '0;
      r_lasts_q   <= '0;
      r_beats_q   <= '0;
    end else begin
      if (ar_push) begin
        ar_bursts_q <= ar_bursts_q + 1'b1;
        ar_beats_q  <= ar_beats_q + 32'(ar_i.len) + 1'b1;
      end
      if (rvalid_o && rready_i) begin
        r_beats_q <= r_beats_q + 1'b1;
        r_lasts_q <= r_lasts_q + 32'(r_o.last);
      end
    end
  end

  `YDM_ASSERT(r_beats_bound_a, r_beats_q <= ar_beats_q)
  `YDM_ASSERT(r_lasts_bound_a, r_lasts_q <= ar_bursts_q)
  `YDM_ASSERT(r_idle_count_a, idle_o |-> r_beats_q == ar_beats_q && r_lasts_q == ar_bursts_q)
`endif

endmodule
