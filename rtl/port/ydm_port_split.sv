`include "ydm_assert.svh"

module ydm_port_split
  import ydm_pkg::*;
  import ydm_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input axi_ax_t ax_i,
    input logic ax_valid_i,
    output logic ax_pop_o,
    output logic piece_valid_o,
    input logic piece_ready_i,
    output logic [PIECE_ADDR_W-1:0] piece_addr_o,
    output logic [PIECE_BYTES-1:0] need_o,
    output piece_walk_t walk_o
);

  localparam int unsigned STEP_W = PIECE_OFS_W + 1;

  logic active_d, active_q;
  logic [PIECE_ADDR_W-1:0] addr_d, addr_q;
  logic [PIECE_OFS_W-1:0] offset_d, offset_q;
  logic [BEATS_W-1:0] left_d, left_q;

  logic [AXI_SIZE_W-1:0] size;
  logic [PIECE_OFS_W-1:0] size_mask;
  logic [PIECE_OFS_W-1:0] start_lane;
  logic [PIECE_OFS_W-1:0] start_offset;
  logic bad_size;
  logic bad_wrap_len;
  logic error;
  logic is_fixed;
  logic is_wrap;
  logic [3:0] len_log;
  logic [3:0] wrap_log;
  logic wrap_in_piece;
  logic [PIECE_OFS_W-1:0] wrap_mask;
  logic [PIECE_ADDR_W-1:0] window_mask;

  logic [PIECE_ADDR_W-1:0] cur_addr;
  logic [PIECE_OFS_W-1:0] cur_offset;
  logic [BEATS_W-1:0] cur_left;
  logic first_beat_here;
  logic [STEP_W-1:0] to_end;
  logic [BEATS_W-1:0] beats;
  logic last;
  logic [STEP_W-1:0] span;
  /* verilator lint_off UNUSEDSIGNAL */
  // the carry of the last byte position is always clear for a valid piece
  logic [STEP_W-1:0] run_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PIECE_OFS_W-1:0] need_lo;
  logic [PIECE_OFS_W-1:0] need_hi;
  logic [PIECE_OFS_W-1:0] gap_lo;
  logic [PIECE_BYTES-1:0] gap;
  logic [PIECE_ADDR_W-1:0] addr_inc;
  logic advance;

  // burst checks
  assign bad_size = ax_i.size > AXI_SIZE_W'(AXI_MAX_SIZE);
  assign is_fixed = ax_i.burst == BURST_FIXED;
  assign is_wrap  = ax_i.burst == BURST_WRAP;
  always_comb begin
    bad_wrap_len = 1'b0;
    len_log = 4'd0;
    unique case (ax_i.len)
      8'd1: len_log = 4'd1;
      8'd3: len_log = 4'd2;
      8'd7: len_log = 4'd3;
      8'd15: len_log = 4'd4;
      default: bad_wrap_len = is_wrap;
    endcase
  end
  assign error = bad_size || bad_wrap_len || ax_i.burst == BURST_RSVD;

  // beat size, clamped for the arithmetic of error bursts
  assign size = bad_size ? AXI_SIZE_W'(AXI_MAX_SIZE) : ax_i.size;
  assign size_mask = ~(PIECE_OFS_W'('1) << size);
  assign start_lane = ax_i.addr[PIECE_OFS_W-1:0];
  assign start_offset = start_lane & ~size_mask;

  // wrap window of 2 to 512 bytes
  assign wrap_log = len_log + 4'(size);
  assign wrap_in_piece = is_wrap && wrap_log <= 4'(PIECE_OFS_W);
  assign wrap_mask = wrap_in_piece ? ~(PIECE_OFS_W'('1) << wrap_log) : '1;
  assign window_mask = is_wrap ? PIECE_ADDR_W'(~({PIECE_ADDR_W{1'b1}} << (wrap_log - 4'(PIECE_OFS_W))))
                               : '1;

  // current piece
  assign cur_addr = active_q ? addr_q : ax_i.addr[AXI_ADDR_W-1:PIECE_OFS_W];
  assign cur_offset = active_q ? offset_q : start_offset;
  assign cur_left = active_q ? left_q : BEATS_W'(ax_i.len) + 1'b1;
  assign first_beat_here = !active_q || is_fixed;

  assign to_end = (STEP_W'(PIECE_BYTES) - STEP_W'(cur_offset)) >> size;

  always_comb begin
    if (error || wrap_in_piece) begin
      beats = cur_left;
    end else if (is_fixed) begin
      beats = BEATS_W'(1);
    end else if (BEATS_W'(to_end) < cur_left) begin
      beats = BEATS_W'(to_end);
    end else begin
      beats = cur_left;
    end
  end
  assign last = beats == cur_left;

  // byte-need mask
  assign span = STEP_W'(beats) << size;
  assign run_end = STEP_W'(cur_offset) + span - 1'b1;
  always_comb begin
    if (wrap_in_piece) begin
      need_lo = cur_offset & ~wrap_mask;
      need_hi = need_lo | wrap_mask;
      gap_lo  = start_offset;
    end else begin
      need_lo = first_beat_here ? start_lane : cur_offset;
      need_hi = run_end[PIECE_OFS_W-1:0];
      gap_lo  = start_lane;
    end
  end
  assign gap = bytes_from(gap_lo) & ~bytes_from(start_lane);
  assign need_o = bytes_from(need_lo) & bytes_upto(need_hi) & ~gap;

  assign piece_valid_o = ax_valid_i;
  assign piece_addr_o = cur_addr;
  assign walk_o.offset = cur_offset;
  assign walk_o.size = size;
  assign walk_o.wrap_mask = wrap_mask;
  assign walk_o.beats_m1 = AXI_LEN_W'(beats - 1'b1);
  assign walk_o.lane_lo = first_beat_here ? start_lane[LANE_W-1:0] : cur_offset[LANE_W-1:0];
  assign walk_o.last = last;
  assign walk_o.error = error;

  // next piece
  assign advance = ax_valid_i && piece_ready_i;
  assign ax_pop_o = advance && last;
  assign addr_inc = cur_addr + 1'b1;

  always_comb begin
    active_d = active_q;
    addr_d   = addr_q;
    offset_d = offset_q;
    left_d   = left_q;
    if (advance) begin
      active_d = !last;
      addr_d   = is_fixed ? cur_addr : (cur_addr & ~window_mask) | (addr_inc & window_mask);
      offset_d = is_fixed ? cur_offset : '0;
      left_d   = cur_left - beats;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      addr_q   <= '0;
      offset_q <= '0;
      left_q   <= '0;
    end else begin
      active_q <= active_d;
      addr_q   <= addr_d;
      offset_q <= offset_d;
      left_q   <= left_d;
    end
  end

  // checks
  `YDM_ASSERT(active_has_burst_a, active_q |-> ax_valid_i)
  `YDM_ASSERT(burst_stable_a, active_q |-> $stable(ax_i))
  `YDM_ASSERT(beats_in_range_a, ax_valid_i |-> beats != '0 && beats <= cur_left)
  `YDM_ASSERT(piece_beats_a, ax_valid_i && !error |-> beats <= BEATS_W'(PIECE_BYTES))
  `YDM_ASSERT(need_nonempty_a, ax_valid_i && !error |-> need_o != '0)
  `YDM_ASSERT(active_left_a, active_q |-> left_q != '0)

endmodule
