`include "ydm_assert.svh"

module ydm_port_rseq
  import ydm_pkg::*;
  import ydm_port_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pick_valid_i,
    input logic [PTAG_W-1:0] pick_tag_i,
    input logic [CHAN_W-1:0] pick_chan_i,
    input logic [RB_IDX_W-1:0] pick_line_i,
    input rd_walk_t pick_walk_i,
    output logic pick_take_o,
    output logic [NUM_CHANNELS-1:0] rb_rd_req_o,
    output logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rb_rd_line_o,
    input logic [NUM_CHANNELS-1:0] rb_rd_gnt_i,
    input logic [NUM_CHANNELS-1:0] rb_rd_valid_i,
    input logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rb_rd_data_i,
    input logic ct_valid_i,
    input logic [NUM_CHANNELS-1:0] ct_sel_i,
    input logic [RB_IDX_W-1:0] ct_line_i,
    input logic [PTAG_W-1:0] ct_tag_i,
    input rd_walk_t ct_walk_i,
    input logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rb_fill_data_i,
    output logic ct_take_o,
    output logic [NUM_CHANNELS-1:0] rb_free_o,
    output logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rb_free_line_o,
    output axi_r_t r_o,
    output logic rvalid_o,
    input logic rready_i,
    output logic beat_valid_o,
    output logic [PTAG_W-1:0] beat_tag_o,
    output logic retire_o,
    output logic [PTAG_W-1:0] retire_tag_o,
    output logic busy_o
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned HALF_W = PIECE_W / 2;

  // piece registers, filled and drained in order
  logic [SLOTS-1:0] used_q;
  logic [SLOTS-1:0] full_q;
  logic [SLOTS-1:0][PTAG_W-1:0] tag_q;
  rd_walk_t [SLOTS-1:0] walk_q;
  logic [SLOTS-1:0][PIECE_W-1:0] data_q;
  logic write_slot_q;
  logic read_slot_q;

  logic fetch_q;
  logic fetch_slot_q;
  logic [NUM_CHANNELS-1:0] fetch_sel_q;

  logic free_valid_q;
  logic [NUM_CHANNELS-1:0] free_sel_q;
  logic [RB_IDX_W-1:0] free_line_q;

  logic slot_open;
  logic pick_fetch;
  logic pick_granted;
  logic beat;
  logic piece_done;
  rd_walk_t head;
  logic [PIECE_W-1:0] fetch_data;
  logic [PIECE_W-1:0] fill_data;

  // read-out request for the picked tag
  assign slot_open  = !used_q[write_slot_q];
  assign pick_fetch = pick_valid_i && !pick_walk_i.zero && slot_open;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rb_rd_req_o[c]  = pick_fetch && pick_chan_i == CHAN_W'(c);
      rb_rd_line_o[c] = pick_line_i;
    end
  end
  assign pick_granted = |(rb_rd_gnt_i & rb_rd_req_o);
  assign pick_take_o = pick_valid_i && slot_open && (pick_walk_i.zero || pick_granted);

  // cut-through only runs while no picked tag waits for a slot
  assign ct_take_o = ct_valid_i && slot_open && !pick_valid_i;

  // r beats from the oldest piece register
  assign head = walk_q[read_slot_q];
  assign rvalid_o = used_q[read_slot_q] && full_q[read_slot_q];
  assign r_o.id = head.id;
  assign r_o.resp = head.resp;
  assign r_o.last = head.last && head.beats_m1 == '0;
  // an ecc error gives slverr with zero data, like the other error responses
  always_comb begin
    if (head.zero || head.resp == RESP_SLVERR) begin
      r_o.data = '0;
    end else if (head.offset[PIECE_OFS_W-1]) begin
      r_o.data = data_q[read_slot_q][PIECE_W-1:HALF_W];
    end else begin
      r_o.data = data_q[read_slot_q][HALF_W-1:0];
    end
  end
  assign beat = rvalid_o && rready_i;
  assign piece_done = beat && head.beats_m1 == '0;
  assign beat_valid_o = rvalid_o;
  assign beat_tag_o = tag_q[read_slot_q];
  assign retire_o = piece_done;
  assign retire_tag_o = tag_q[read_slot_q];

  // slot control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      full_q <= '0;
      tag_q <= '0;
      walk_q <= '0;
      write_slot_q <= 1'b0;
      read_slot_q <= 1'b0;
      fetch_q <= 1'b0;
      fetch_slot_q <= 1'b0;
      fetch_sel_q <= '0;
      free_valid_q <= 1'b0;
      free_sel_q <= '0;
      free_line_q <= '0;
    end else begin
      fetch_q <= pick_take_o && !pick_walk_i.zero;
      fetch_slot_q <= write_slot_q;
      fetch_sel_q <= rb_rd_gnt_i & rb_rd_req_o;
      free_valid_q <= ct_take_o;
      free_sel_q <= ct_sel_i;
      free_line_q <= ct_line_i;

      if (fetch_q) begin
        full_q[fetch_slot_q] <= 1'b1;
      end

      if (beat) begin
        if (piece_done) begin
          used_q[read_slot_q] <= 1'b0;
          full_q[read_slot_q] <= 1'b0;
          read_slot_q <= !read_slot_q;
        end else begin
          walk_q[read_slot_q].beats_m1 <= head.beats_m1 - 1'b1;
          walk_q[read_slot_q].offset   <= next_offset(head.offset, head.size, head.wrap_mask);
        end
      end

      if (pick_take_o) begin
        used_q[write_slot_q] <= 1'b1;
        full_q[write_slot_q] <= pick_walk_i.zero;
        tag_q[write_slot_q] <= pick_tag_i;
        walk_q[write_slot_q] <= pick_walk_i;
        write_slot_q <= !write_slot_q;
      end else if (ct_take_o) begin
        used_q[write_slot_q] <= 1'b1;
        full_q[write_slot_q] <= 1'b1;
        tag_q[write_slot_q] <= ct_tag_i;
        walk_q[write_slot_q] <= ct_walk_i;
        write_slot_q <= !write_slot_q;
      end
    end
  end

  // piece data
  always_comb begin
    fetch_data = '0;
    fill_data  = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fetch_data |= fetch_sel_q[c] ? rb_rd_data_i[c] : '0;
      fill_data |= ct_sel_i[c] ? rb_fill_data_i[c] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      data_q[fetch_slot_q] <= fetch_data;
    end
    if (ct_take_o) begin
      data_q[write_slot_q] <= fill_data;
    end
  end

  // line release after cut-through
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rb_free_o[c] = free_valid_q && free_sel_q[c];
      rb_free_line_o[c] = free_line_q;
    end
  end

  assign busy_o = (|used_q) || fetch_q || free_valid_q;

  // checks
  `YDM_ASSERT(fetch_data_a, fetch_q |-> (rb_rd_valid_i & fetch_sel_q) == fetch_sel_q)
  `YDM_ASSERT(no_stray_data_a, (rb_rd_valid_i & ~(fetch_q ? fetch_sel_q : '0)) == '0)
  `YDM_ASSERT(fetch_onehot_a, fetch_q |-> $onehot(fetch_sel_q))
  `YDM_ASSERT(fetch_slot_reserved_a, fetch_q |-> used_q[fetch_slot_q] && !full_q[fetch_slot_q])
  `YDM_ASSERT(one_take_a, !(pick_take_o && ct_take_o))
  `YDM_ASSERT(pick_chan_range_a,
              pick_valid_i && !pick_walk_i.zero |-> 32'(pick_chan_i) < NUM_CHANNELS)
  `YDM_ASSERT(rvalid_stable_a, rvalid_o && !rready_i |=> rvalid_o && $stable(r_o))
  `YDM_ASSERT(rd_req_held_a, (|rb_rd_req_o) && !pick_granted |=> (|rb_rd_req_o) && $stable
                             (rb_rd_req_o) && $stable(pick_line_i))
  `YDM_ASSERT(full_used_a, (full_q & ~used_q) == '0)

endmodule
