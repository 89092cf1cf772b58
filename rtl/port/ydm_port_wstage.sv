`include "ydm_assert.svh"

module ydm_port_wstage
  import ydm_pkg::*;
  import ydm_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic piece_valid_i,
    input wr_desc_t piece_i,
    output logic piece_ready_o,
    input axi_w_t w_i,
    input logic wvalid_i,
    input logic w_enable_i,
    output logic wready_o,
    output logic wr_req_valid_o,
    output wr_piece_t wr_req_o,
    input logic wr_gnt_i,
    output wr_line_t wr_line_o,
    output logic retire_o,
    output logic [AXI_ID_W-1:0] retire_id_o,
    output axi_resp_e retire_resp_o,
    output logic retire_last_o,
    input logic retire_room_i,
    output logic busy_o
);

  localparam int unsigned HALF_BYTES = PIECE_BYTES / 2;

  logic [STAGE_LINES-1:0] used_q;
  logic [STAGE_LINES-1:0] done_q;
  wr_desc_t [STAGE_LINES-1:0] desc_q;
  logic [STAGE_LINES-1:0][PIECE_W-1:0] data_q;
  logic [STAGE_LINES-1:0][PIECE_BYTES-1:0] strb_q;
  logic [STAGE_W-1:0] alloc_ptr_q;
  logic [STAGE_W-1:0] w_ptr_q;
  logic [STAGE_W-1:0] head_ptr_q;
  logic release_q;
  logic [STAGE_W-1:0] release_line_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the collecting line uses only its beat walk, the head only its address and id
  wr_desc_t cur;
  logic alloc;
  logic w_beat;
  logic [LANE_W-1:0] lane_hi;
  logic [HALF_BYTES-1:0] lane_mask;
  logic [HALF_BYTES-1:0] beat_strb;
  logic [PIECE_BYTES-1:0] piece_strb;
  logic [PIECE_W-1:0] piece_data;
  logic beat_last;

  wr_desc_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_ready;
  logic head_empty;
  logic offer;
  logic granted;
  logic dropped;

  // line allocation in AW order
  assign piece_ready_o = !used_q[alloc_ptr_q];
  assign alloc = piece_valid_i && piece_ready_o;

  // w beats fill the oldest line still collecting
  assign cur = desc_q[w_ptr_q];
  assign wready_o = w_enable_i && used_q[w_ptr_q] && !done_q[w_ptr_q];
  assign w_beat = wvalid_i && wready_o;
  assign beat_last = cur.beats_m1 == '0;

  // lanes of this beat, strobes outside them are ignored
  assign lane_hi = cur.offset[LANE_W-1:0] | ~(LANE_W'('1) << cur.size);
  always_comb begin
    for (int k = 0; k < HALF_BYTES; k++) begin
      lane_mask[k] = LANE_W'(k) >= cur.lane_lo && LANE_W'(k) <= lane_hi;
    end
  end
  assign beat_strb = cur.drop ? '0 : w_i.strb & lane_mask;
  assign piece_strb = cur.offset[PIECE_OFS_W-1] ? {beat_strb, HALF_BYTES'(0)}
                                                : {HALF_BYTES'(0), beat_strb};
  assign piece_data = {w_i.data, w_i.data};

  // head line leaves when granted, or at once when it has nothing to write
  assign head = desc_q[head_ptr_q];
  assign head_ready = used_q[head_ptr_q] && done_q[head_ptr_q] && retire_room_i;
  assign head_empty = strb_q[head_ptr_q] == '0;
  assign offer = head_ready && !head.drop && !head_empty;
  assign granted = offer && wr_gnt_i;
  assign dropped = head_ready && (head.drop || head_empty);

  assign wr_req_valid_o = offer;
  assign wr_req_o.chan = head.chan;
  assign wr_req_o.addr = head.addr;
  assign wr_req_o.mask = strb_q[head_ptr_q];
  assign wr_req_o.qos = head.qos;

  // line data in the cycle after the grant
  assign wr_line_o.data = data_q[release_line_q];
  assign wr_line_o.strb = strb_q[release_line_q];

  assign retire_o = granted || dropped;
  assign retire_id_o = head.id;
  assign retire_resp_o = head.resp;
  assign retire_last_o = head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      done_q <= '0;
      desc_q <= '0;
      strb_q <= '0;
      alloc_ptr_q <= '0;
      w_ptr_q <= '0;
      head_ptr_q <= '0;
      release_q <= 1'b0;
      release_line_q <= '0;
    end else begin
      release_q <= granted;
      if (granted) begin
        release_line_q <= head_ptr_q;
      end
      if (release_q) begin
        used_q[release_line_q] <= 1'b0;
        done_q[release_line_q] <= 1'b0;
      end

      if (w_beat) begin
        strb_q[w_ptr_q] <= strb_q[w_ptr_q] | piece_strb;
        desc_q[w_ptr_q].beats_m1 <= cur.beats_m1 - 1'b1;
        desc_q[w_ptr_q].offset <= next_offset(cur.offset, cur.size, cur.wrap_mask);
        desc_q[w_ptr_q].lane_lo <= LANE_W'(next_offset(cur.offset, cur.size, cur.wrap_mask));
        if (beat_last) begin
          done_q[w_ptr_q] <= 1'b1;
          w_ptr_q <= w_ptr_q + 1'b1;
        end
      end

      if (granted || dropped) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (dropped) begin
        used_q[head_ptr_q] <= 1'b0;
        done_q[head_ptr_q] <= 1'b0;
      end

      if (alloc) begin
        used_q[alloc_ptr_q] <= 1'b1;
        done_q[alloc_ptr_q] <= 1'b0;
        desc_q[alloc_ptr_q] <= piece_i;
        strb_q[alloc_ptr_q] <= '0;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  // line data, byte enables from the strobes
  always_ff @(posedge clk_i) begin
    if (w_beat) begin
      for (int k = 0; k < PIECE_BYTES; k++) begin
        if (piece_strb[k]) begin
          data_q[w_ptr_q][8*k+:8] <= piece_data[8*k+:8];
        end
      end
    end
  end

  assign busy_o = |used_q;

  // checks
  `YDM_ASSERT(wlast_match_a, w_beat |-> w_i.last == (cur.last && beat_last))
  `YDM_ASSERT(alloc_free_line_a, alloc |-> !used_q[alloc_ptr_q])
  `YDM_ASSERT(gnt_when_offered_a, wr_gnt_i |-> offer)
  `YDM_ASSERT(wr_req_stable_a, wr_req_valid_o && !wr_gnt_i |=> wr_req_valid_o && $stable(wr_req_o))
  `YDM_ASSERT(done_used_a, (done_q & ~used_q) == '0)
  `YDM_ASSERT(release_distinct_a, release_q |-> !(alloc && alloc_ptr_q == release_line_q))

endmodule
