`include "ydm_assert.svh"

module ydm_port_tags
  import ydm_pkg::*;
  import ydm_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX   = 0,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic interleave_dis_i,
    output logic alloc_ready_o,
    input logic alloc_i,
    input rd_walk_t alloc_walk_i,
    output logic [PTAG_W-1:0] alloc_tag_o,
    input logic [NUM_CHANNELS-1:0] rb_fill_valid_i,
    input rb_owner_t [NUM_CHANNELS-1:0] rb_fill_i,
    input logic [NUM_CHANNELS-1:0] rb_fill_error_i,
    output logic ct_valid_o,
    output logic [NUM_CHANNELS-1:0] ct_sel_o,
    output logic [RB_IDX_W-1:0] ct_line_o,
    output logic [PTAG_W-1:0] ct_tag_o,
    output rd_walk_t ct_walk_o,
    input logic ct_take_i,
    output logic pick_valid_o,
    output logic [PTAG_W-1:0] pick_tag_o,
    output logic [CHAN_W-1:0] pick_chan_o,
    output logic [RB_IDX_W-1:0] pick_line_o,
    output rd_walk_t pick_walk_o,
    input logic pick_take_i,
    input logic beat_valid_i,
    input logic [PTAG_W-1:0] beat_tag_i,
    input logic retire_i,
    input logic [PTAG_W-1:0] retire_tag_i,
    output logic busy_o
);

  // table
  logic [PTAGS-1:0] valid_q;
  logic [PTAGS-1:0] youngest_q;
  logic [PTAGS-1:0] wait_q;
  logic [PTAGS-1:0] issued_q;
  logic [PTAGS-1:0] present_q;
  logic [PTAGS-1:0] succ_valid_q;
  logic [PTAGS-1:0][PTAG_W-1:0] succ_q;
  logic [PTAGS-1:0][CHAN_W-1:0] chan_q;
  logic [PTAGS-1:0][RB_IDX_W-1:0] line_q;
  rd_walk_t [PTAGS-1:0] walk_q;

  // allocation
  logic [PTAGS-1:0] free_vec;
  logic [PTAG_W-1:0] alloc_tag;
  logic [PTAGS-1:0] id_hit;
  logic [PTAG_W-1:0] id_hit_tag;
  logic [PTAG_W-1:0] last_tag_q;
  logic last_seen_q;
  logic pred_hit;
  logic [PTAG_W-1:0] pred_tag;
  logic new_wait;
  logic fix_valid_q;
  logic [PTAG_W-1:0] fix_tag_q;
  logic [PTAG_W-1:0] fix_pred_q;

  // fills
  logic [NUM_CHANNELS-1:0] fill_own;
  logic [NUM_CHANNELS-1:0] fill_ct;
  logic [PTAGS-1:0][NUM_CHANNELS-1:0] fill_hit;

  // pick
  logic [PTAGS-1:0] eligible;
  logic [PTAGS-1:0] pick_gnt;
  logic [PTAG_W-1:0] pick_idx;
  logic pick_load;
  logic pick_valid_q;
  logic [PTAG_W-1:0] pick_tag_q;
  logic [CHAN_W-1:0] pick_chan_q;
  logic [RB_IDX_W-1:0] pick_line_q;
  rd_walk_t pick_walk_q;
  logic ct_issue;

  // lowest free tag
  assign free_vec = ~valid_q;
  assign alloc_ready_o = |free_vec;
  always_comb begin
    alloc_tag = '0;
    for (int i = PTAGS - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        alloc_tag = PTAG_W'(i);
      end
    end
  end
  assign alloc_tag_o = alloc_tag;

  // youngest outstanding tag of the same id
  always_comb begin
    id_hit_tag = '0;
    for (int i = 0; i < PTAGS; i++) begin
      id_hit[i] = valid_q[i] && youngest_q[i] && walk_q[i].id == alloc_walk_i.id;
      id_hit_tag |= id_hit[i] ? PTAG_W'(i) : '0;
    end
  end

  // Without interleaving every tag waits for the one allocated before it, so
  // whole bursts leave in AR order.
  always_comb begin
    if (interleave_dis_i) begin
      pred_hit = last_seen_q && valid_q[last_tag_q];
      pred_tag = last_tag_q;
    end else begin
      pred_hit = |id_hit;
      pred_tag = id_hit_tag;
    end
  end
  assign new_wait = pred_hit && !issued_q[pred_tag];

  // fills for this port, and the one a free r path can take directly
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fill_own[c] = rb_fill_valid_i[c] && rb_fill_i[c].port == PORT_W'(PORT_INDEX);
      fill_ct[c] = fill_own[c] && !pick_valid_q && valid_q[rb_fill_i[c].ptag]
          && !wait_q[rb_fill_i[c].ptag] && !issued_q[rb_fill_i[c].ptag];
      for (int i = 0; i < PTAGS; i++) begin
        fill_hit[i][c] = fill_own[c] && rb_fill_i[c].ptag == PTAG_W'(i);
      end
    end
  end

  // lowest channel wins
  always_comb begin
    ct_sel_o  = fill_ct & (~fill_ct + 1'b1);
    ct_tag_o  = '0;
    ct_line_o = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ct_tag_o |= ct_sel_o[c] ? rb_fill_i[c].ptag : '0;
      ct_line_o |= ct_sel_o[c] ? rb_fill_i[c].line : '0;
    end
  end
  assign ct_valid_o = |fill_ct;
  // a line that failed its check turns the piece into SLVERR beats, cut through or read out
  always_comb begin
    ct_walk_o = walk_q[ct_tag_o];
    if ((ct_sel_o & rb_fill_error_i) != '0) begin
      ct_walk_o.resp = worse_resp(ct_walk_o.resp, RESP_SLVERR);
    end
  end
  assign ct_issue  = ct_valid_o && ct_take_i;

  // pick among tags whose data is present and whose predecessor is issued
  assign eligible  = valid_q & present_q & ~wait_q & ~issued_q;
  assign pick_load = (|eligible) && (!pick_valid_q || pick_take_i);

  ydm_rr_arb #(
      .N(PTAGS)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(pick_load),
      .gnt_o    (pick_gnt),
      .gnt_idx_o(pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q   <= '0;
      pick_chan_q  <= '0;
      pick_line_q  <= '0;
      pick_walk_q  <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= 1'b1;
        pick_tag_q   <= pick_idx;
        pick_chan_q  <= chan_q[pick_idx];
        pick_line_q  <= line_q[pick_idx];
        pick_walk_q  <= walk_q[pick_idx];
      end else if (pick_take_i) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_tag_o   = pick_tag_q;
  assign pick_chan_o  = pick_chan_q;
  assign pick_line_o  = pick_line_q;
  assign pick_walk_o  = pick_walk_q;

  // table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      youngest_q <= '0;
      wait_q <= '0;
      issued_q <= '0;
      present_q <= '0;
      succ_valid_q <= '0;
      succ_q <= '0;
      chan_q <= '0;
      line_q <= '0;
      walk_q <= '0;
      last_tag_q <= '0;
      last_seen_q <= 1'b0;
      fix_valid_q <= 1'b0;
      fix_tag_q <= '0;
      fix_pred_q <= '0;
    end else begin
      // data present
      for (int i = 0; i < PTAGS; i++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (fill_hit[i][c]) begin
            present_q[i] <= 1'b1;
            chan_q[i] <= CHAN_W'(c);
            line_q[i] <= rb_fill_i[c].line;
            if (rb_fill_error_i[c]) begin
              walk_q[i].resp <= worse_resp(walk_q[i].resp, RESP_SLVERR);
            end
          end
        end
      end

      // issue into the read-out path releases the successor
      if (pick_load) begin
        issued_q[pick_idx] <= 1'b1;
        if (succ_valid_q[pick_idx]) begin
          wait_q[succ_q[pick_idx]] <= 1'b0;
        end
      end
      if (ct_issue) begin
        issued_q[ct_tag_o] <= 1'b1;
        if (succ_valid_q[ct_tag_o]) begin
          wait_q[succ_q[ct_tag_o]] <= 1'b0;
        end
      end

      // A predecessor issued in the cycle its successor was allocated had no
      // link yet, so the wait is dropped one cycle later.
      fix_valid_q <= alloc_i && new_wait;
      fix_tag_q   <= alloc_tag;
      fix_pred_q  <= pred_tag;
      if (fix_valid_q && issued_q[fix_pred_q]) begin
        wait_q[fix_tag_q] <= 1'b0;
      end

      if (retire_i) begin
        valid_q[retire_tag_i] <= 1'b0;
      end

      if (alloc_i) begin
        valid_q[alloc_tag] <= 1'b1;
        youngest_q <= (youngest_q & ~id_hit) | (PTAGS'(1) << alloc_tag);
        wait_q[alloc_tag] <= new_wait;
        issued_q[alloc_tag] <= 1'b0;
        present_q[alloc_tag] <= alloc_walk_i.zero;
        succ_valid_q[alloc_tag] <= 1'b0;
        walk_q[alloc_tag] <= alloc_walk_i;
        if (pred_hit) begin
          succ_valid_q[pred_tag] <= 1'b1;
          succ_q[pred_tag] <= alloc_tag;
        end
        last_tag_q  <= alloc_tag;
        last_seen_q <= 1'b1;
      end
    end
  end

  assign busy_o = (|valid_q) || pick_valid_q;

  // checks
  `YDM_ASSERT(alloc_when_free_a, alloc_i |-> alloc_ready_o)
  `YDM_ASSERT(alloc_tag_free_a, alloc_i |-> !valid_q[alloc_tag])
  `YDM_ASSERT(id_hit_onehot_a, $onehot0(id_hit))
  `YDM_ASSERT(wait_unissued_a, (wait_q & issued_q & valid_q) == '0)
  `YDM_ASSERT(issued_present_a, (issued_q & valid_q & ~present_q) == '0)
  `YDM_ASSERT(pick_tag_valid_a, pick_valid_q |-> valid_q[pick_tag_q] && issued_q[pick_tag_q])
  `YDM_ASSERT(pick_take_valid_a, pick_take_i |-> pick_valid_q)
  `YDM_ASSERT(pick_idx_a, pick_load |-> eligible[pick_idx] && pick_gnt[pick_idx])
  `YDM_ASSERT(ct_take_valid_a, ct_take_i |-> ct_valid_o)
  `YDM_ASSERT(retire_valid_a, retire_i |-> valid_q[retire_tag_i] && issued_q[retire_tag_i])
  `YDM_ASSERT(beat_has_tag_a, beat_valid_i |-> valid_q[beat_tag_i] && issued_q[beat_tag_i])
  `YDM_ASSERT(no_alloc_retire_clash_a, !(alloc_i && retire_i && alloc_tag == retire_tag_i))
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_fill_check
    `YDM_ASSERT(fill_tag_waiting_a,
                fill_own[c] |-> valid_q[rb_fill_i[c].ptag] && !present_q[rb_fill_i[c].ptag]
                    && !walk_q[rb_fill_i[c].ptag].zero)
  end

endmodule
