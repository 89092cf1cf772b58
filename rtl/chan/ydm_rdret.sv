`include "ydm_assert.svh"

module ydm_rdret
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6
) (
    input logic clk_i,
    input logic rst_ni,
    // only the quotas of the ports of this build are used
    /* verilator lint_off UNUSEDSIGNAL */
    input port_cfg_t [MAX_PORTS-1:0] port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ecc_en_i,
    input logic [FILL_LINES_W-1:0] fill_lines_i,
    input logic rb_alloc_i,
    input logic [PORT_W-1:0] rb_alloc_port_i,
    output logic rb_line_ok_o,
    output logic [RB_IDX_W-1:0] rb_free_line_o,
    output logic [NUM_PORTS-1:0] rb_quota_ok_o,
    input logic reserve_alloc_i,
    output logic reserve_ok_o,
    output logic [RB_IDX_W-1:0] reserve_line_o,
    input logic rd_fill_valid_i,
    input rb_owner_t rd_fill_owner_i,
    input logic rd_fill_merge_i,
    input logic [RB_FILL_COPIES-1:0] rd_fill_select_i,
    input logic [PIECE_W-1:0] rd_fill_data_i,
    input logic rd_fill_error_i,
    input logic [ECC_WORDS-1:0] rd_fill_poison_i,
    input logic fwd_fill_valid_i,
    input rb_owner_t fwd_fill_owner_i,
    input logic [PIECE_W-1:0] fwd_fill_data_i,
    input logic [ECC_WORDS-1:0] fwd_fill_poison_i,
    output logic fwd_fill_ready_o,
    output logic fill_valid_o,
    output rb_owner_t fill_o,
    output logic [PIECE_W-1:0] fill_data_o,
    output logic fill_error_o,
    output logic merge_fill_valid_o,
    output rb_owner_t merge_fill_o,
    output logic [ECC_WORDS-1:0] merge_fill_poison_o,
    input logic merge_rd_req_i,
    input logic [RB_IDX_W-1:0] merge_rd_line_i,
    output logic merge_rd_gnt_o,
    input logic [NUM_PORTS-1:0] rd_req_i,
    input logic [NUM_PORTS-1:0][RB_IDX_W-1:0] rd_line_i,
    output logic [NUM_PORTS-1:0] rd_gnt_o,
    output logic [NUM_PORTS-1:0] rd_valid_o,
    output logic [PIECE_W-1:0] rd_data_o,
    input logic [NUM_PORTS-1:0] free_i,
    input logic [NUM_PORTS-1:0][RB_IDX_W-1:0] free_line_i
);

  localparam int unsigned COUNT_W = RB_IDX_W + 1;
  localparam int unsigned GROUP = 8;
  localparam int unsigned NUM_GROUPS = RB_DEPTH / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned FILL_SEG_W = PIECE_W / (RB_FILL_COPIES - 1);

  // lowest set bit of an 8-bit group
  function automatic logic [GROUP_W-1:0] lowest_in_group(logic [GROUP-1:0] bits);
    logic [  GROUP-1:0] below;
    logic [GROUP_W-1:0] index;
    below[0] = 1'b0;
    for (int i = 1; i < GROUP; i++) begin
      below[i] = below[i-1] || bits[i-1];
    end
    index = '0;
    for (int i = 0; i < GROUP; i++) begin
      if (bits[i] && !below[i]) begin
        index |= GROUP_W'(i);
      end
    end
    return index;
  endfunction

  // lowest set bit of the line vector, two levels of eight
  function automatic logic [RB_IDX_W-1:0] lowest_line(logic [RB_DEPTH-1:0] lines);
    logic [NUM_GROUPS-1:0] group_any;
    logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_low;
    logic [GROUP_W-1:0] group;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g] = |lines[g*GROUP+:GROUP];
      group_low[g] = lowest_in_group(lines[g*GROUP+:GROUP]);
    end
    group = lowest_in_group(group_any);
    return {group, group_low[group]};
  endfunction

  logic [RB_DEPTH-1:0] free_d, free_q;
  logic [RB_DEPTH-1:0] free_others;
  logic [RB_DEPTH-1:0] reserve_d, reserve_q;
  logic [RB_DEPTH-1:0] reserve_free;
  logic [RB_DEPTH-1:0] reserve_others;
  logic [RB_IDX_W-1:0] reserve_line_d, reserve_line_q;
  logic reserve_ok_d, reserve_ok_q;
  logic [RB_DEPTH-1:0] release_lines;
  logic [RB_IDX_W-1:0] next_line_d, next_line_q;
  logic next_ok_d, next_ok_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] count_d, count_q;

  logic ram_we;
  logic ram_re;
  logic [RB_IDX_W-1:0] read_line;
  logic [NUM_PORTS-1:0] rd_valid_q;

  // line offered to the next read grant
  assign rb_line_ok_o   = next_ok_q;
  assign rb_free_line_o = next_line_q;

  // fill reserve, the top lines of the buffer
  always_comb begin
    int unsigned lines;
    lines = (fill_lines_i == '0) ? 1 : 32'(fill_lines_i);
    for (int line = 0; line < RB_DEPTH; line++) begin
      reserve_d[line] = ecc_en_i && (line >= RB_DEPTH - lines);
    end
  end

  // A grant takes the offered line, so the following offer is picked from the
  // other free lines and two grants in a row never share a line.
  always_comb begin
    free_others = free_q & ~reserve_q;
    free_others[next_line_q] = 1'b0;
    next_line_d = next_line_q;
    next_ok_d = next_ok_q;
    if (rb_alloc_i) begin
      next_line_d = lowest_line(free_others);
      next_ok_d   = |free_others;
    end else if (!next_ok_q || reserve_q[next_line_q]) begin
      next_line_d = lowest_line(free_q & ~reserve_q);
      next_ok_d   = |(free_q & ~reserve_q);
    end
  end

  // The reserve offer is picked again every cycle, since its lines change only by release.
  always_comb begin
    reserve_free = free_q & reserve_q;
    reserve_others = reserve_free;
    reserve_others[reserve_line_q] = 1'b0;
    if (reserve_alloc_i) begin
      reserve_line_d = lowest_line(reserve_others);
      reserve_ok_d   = |reserve_others;
    end else begin
      reserve_line_d = lowest_line(reserve_free);
      reserve_ok_d   = |reserve_free;
    end
  end

  assign reserve_ok_o   = reserve_ok_q;
  assign reserve_line_o = reserve_line_q;

  // lines released by read-out and cut-through
  always_comb begin
    release_lines = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (free_i[p]) begin
        release_lines[free_line_i[p]] = 1'b1;
      end
    end
    if (ram_re) begin
      release_lines[read_line] = 1'b1;
    end
  end

  always_comb begin
    free_d = free_q;
    if (rb_alloc_i) begin
      free_d[next_line_q] = 1'b0;
    end
    if (reserve_alloc_i) begin
      free_d[reserve_line_q] = 1'b0;
    end
    free_d = free_d | release_lines;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q         <= '1;
      next_line_q    <= '0;
      next_ok_q      <= 1'b1;
      reserve_q      <= '0;
      reserve_line_q <= '0;
      reserve_ok_q   <= 1'b0;
    end else begin
      free_q         <= free_d;
      next_line_q    <= next_line_d;
      next_ok_q      <= next_ok_d;
      reserve_q      <= reserve_d;
      reserve_line_q <= reserve_line_d;
      reserve_ok_q   <= reserve_ok_d;
    end
  end

  // lines held per port against the quota
  // The count and quota flag are formed with and without this cycle's allocation beside the
  // arbitration, so that the arbiter's grant only selects between them.
  logic [NUM_PORTS-1:0][COUNT_W-1:0] count_kept, count_taken;
  logic [NUM_PORTS-1:0] quota_ok_kept, quota_ok_taken;
  logic [NUM_PORTS-1:0] alloc_port;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      count_kept[p] = count_q[p] - COUNT_W'(rd_gnt_o[p]) - COUNT_W'(free_i[p]);
      count_taken[p] = count_kept[p] + 1'b1;
      quota_ok_kept[p] = (port_cfg_i[p].rb_quota == '0) ||
          (count_kept[p] < COUNT_W'(port_cfg_i[p].rb_quota));
      quota_ok_taken[p] = (port_cfg_i[p].rb_quota == '0) ||
          (count_taken[p] < COUNT_W'(port_cfg_i[p].rb_quota));
      alloc_port[p] = rb_alloc_i && (rb_alloc_port_i == PORT_W'(p));
      count_d[p] = alloc_port[p] ? count_taken[p] : count_kept[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // quota flags registered from the next counts, to keep the compare out of arbitration
  logic [NUM_PORTS-1:0] quota_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_ok_q <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        quota_ok_q[p] <= alloc_port[p] ? quota_ok_taken[p] : quota_ok_kept[p];
      end
    end
  end

  assign rb_quota_ok_o = quota_ok_q;

  // fills, dram data ahead of forward copies
  // A line of the reserve belongs to a partial write's fill, so its data goes to the merge
  // step and no port hears of it. A read fill carries that as a bit from its RD. A forward fill
  // looks its line up, which starts at the forward engine's flops.
  logic fill_select;
  logic fill_any;
  logic fwd_reserved;
  logic [ECC_WORDS-1:0] fill_poison;

  assign fill_select = rd_fill_select_i[0];
  assign fwd_reserved = reserve_q[fwd_fill_owner_i.line];

  assign fwd_fill_ready_o = !fill_select;
  assign fill_any = fill_select || fwd_fill_valid_i;
  assign fill_o = fill_select ? rd_fill_owner_i : fwd_fill_owner_i;
  assign fill_poison = fill_select ? rd_fill_poison_i : fwd_fill_poison_i;
  assign fill_valid_o = fill_select ? !rd_fill_merge_i : (fwd_fill_valid_i && !fwd_reserved);
  assign fill_error_o = fill_select ? rd_fill_error_i : (fwd_fill_valid_i && (|fwd_fill_poison_i));
  assign merge_fill_valid_o = fill_select ? rd_fill_merge_i : (fwd_fill_valid_i && fwd_reserved);
  assign merge_fill_o = fill_o;
  assign merge_fill_poison_o = fill_poison;
  assign ram_we = fill_any;

  // one select copy per data segment
  for (genvar s = 0; s < RB_FILL_COPIES - 1; s++) begin : g_fill_data
    assign fill_data_o[s*FILL_SEG_W+:FILL_SEG_W] = rd_fill_select_i[s+1] ?
        rd_fill_data_i[s*FILL_SEG_W+:FILL_SEG_W] : fwd_fill_data_i[s*FILL_SEG_W+:FILL_SEG_W];
  end

  // The merge step reads when no port asks, and after one cycle of waiting it takes the
  // port ahead of them, so its wait is bounded under continuous read-out.
  logic merge_wait_q;
  logic merge_first;
  logic [NUM_PORTS-1:0] port_req;

  assign merge_first = merge_rd_req_i && merge_wait_q;
  assign port_req = merge_first ? '0 : rd_req_i;
  assign merge_rd_gnt_o = merge_rd_req_i && (merge_first || (rd_req_i == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_wait_q <= 1'b0;
    end else begin
      merge_wait_q <= merge_rd_req_i && !merge_rd_gnt_o;
    end
  end

  // read-out to the ports
  ydm_rr_arb #(
      .N(NUM_PORTS)
  ) u_rr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (port_req),
      .advance_i(1'b1),
      .gnt_o    (rd_gnt_o),
      // the one-hot grant is all that is needed
      /* verilator lint_off PINCONNECTEMPTY */
      .gnt_idx_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the merge step releases its line by reading it, as read-out does
  always_comb begin
    read_line = merge_rd_gnt_o ? merge_rd_line_i : '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_gnt_o[p]) begin
        read_line |= rd_line_i[p];
      end
    end
  end

  assign ram_re = (|rd_gnt_o) || merge_rd_gnt_o;

  ydm_ram_1r1w #(
      .DEPTH(RB_DEPTH),
      .WIDTH(PIECE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(fill_o.line),
      .wdata_i(fill_data_o),
      .re_i   (ram_re),
      .raddr_i(read_line),
      .rdata_o(rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_gnt_o;
    end
  end

  assign rd_valid_o = rd_valid_q;

  // checks
`ifdef YDM_ASSERT_ON
  logic [RB_DEPTH-1:0] filled_q;
  logic [RB_DEPTH-1:0] release_count_ok;
  logic release_of_free;
  logic release_unfilled;
  logic [NUM_PORTS-1:0] count_underflow;
  logic [NUM_PORTS-1:0] quota_ok_now;

  // a line is released by at most one source in a cycle
  always_comb begin
    int unsigned sources;
    release_of_free  = 1'b0;
    release_unfilled = 1'b0;
    for (int line = 0; line < RB_DEPTH; line++) begin
      sources = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (free_i[p] && (free_line_i[p] == RB_IDX_W'(line))) begin
          sources++;
        end
      end
      if (ram_re && (read_line == RB_IDX_W'(line))) begin
        sources++;
      end
      release_count_ok[line] = (sources <= 1);
      if ((sources != 0) && free_q[line]) begin
        release_of_free = 1'b1;
      end
      if ((sources != 0) && !filled_q[line] && !(ram_we && (fill_o.line == RB_IDX_W'(line)))) begin
        release_unfilled = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      quota_ok_now[p] = (port_cfg_i[p].rb_quota == '0) ||
          (count_q[p] < COUNT_W'(port_cfg_i[p].rb_quota));
      count_underflow[p] = ({1'b0, count_q[p]} + (COUNT_W + 1)'(rb_alloc_i &&
          (rb_alloc_port_i == PORT_W'(p)))) < ((COUNT_W + 1)'(rd_gnt_o[p]) +
          (COUNT_W + 1)'(free_i[p]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      filled_q <= (filled_q | (ram_we ? (RB_DEPTH'(1) << fill_o.line) : '0)) & ~release_lines;
    end
  end

  `YDM_ASSERT(alloc_with_line_a, rb_alloc_i |-> next_ok_q)
  `YDM_ASSERT(offered_not_reserved_a, rb_alloc_i |-> !reserve_q[next_line_q])
  `YDM_ASSERT(
      reserve_alloc_a,
      reserve_alloc_i |-> reserve_ok_q && free_q[reserve_line_q] && reserve_q[reserve_line_q])
  `YDM_ASSERT(one_alloc_a, !(rb_alloc_i && reserve_alloc_i))
  `YDM_ASSERT(reserve_static_a, (reserve_q != reserve_d) |-> (free_q == '1))
  `YDM_ASSERT(off_no_reserve_a, !ecc_en_i |-> !reserve_alloc_i && !merge_rd_req_i)
  `YDM_ASSERT(off_no_poison_a, !ecc_en_i |-> (fwd_fill_poison_i == '0))
  `YDM_ASSERT(merge_rd_reserved_a, merge_rd_gnt_o |-> reserve_q[merge_rd_line_i])
  `YDM_ASSERT(merge_rd_one_a, merge_rd_gnt_o |-> (rd_gnt_o == '0))
  `YDM_ASSERT(alloc_port_range_a, rb_alloc_i |-> rb_alloc_port_i < PORT_W'(NUM_PORTS))
  `YDM_ASSERT(offered_line_free_a, next_ok_q |-> free_q[next_line_q])
  `YDM_ASSERT(no_double_free_a, &release_count_ok && !release_of_free)
  `YDM_ASSERT(release_filled_a, !release_unfilled)
  `YDM_ASSERT(fill_owned_line_a, fill_any |-> !free_q[fill_o.line])
  `YDM_ASSERT(fill_select_a, rd_fill_select_i == {RB_FILL_COPIES{rd_fill_valid_i}})
  `YDM_ASSERT(fill_merge_bit_a,
              rd_fill_valid_i |-> rd_fill_merge_i == reserve_q[rd_fill_owner_i.line])
  `YDM_ASSERT(fill_once_a, fill_any |-> !filled_q[fill_o.line])
  `YDM_ASSERT(read_not_written_a, !(ram_re && ram_we && (read_line == fill_o.line)))
  `YDM_ASSERT(count_underflow_a, count_underflow == '0)
  `YDM_ASSERT(quota_flag_a, $stable(port_cfg_i) |-> quota_ok_q == quota_ok_now)
  `YDM_ASSERT(fwd_fill_stable_a,
              fwd_fill_valid_i && !fwd_fill_ready_o |=> fwd_fill_valid_i && ($stable
              (fwd_fill_owner_i)))
  `YDM_ASSERT(rd_valid_onehot_a, $onehot0(rd_valid_o))
  `YDM_ASSERT_KNOWN(fill_valid_known_a, fill_valid_o)
  `YDM_ASSERT_KNOWN(merge_fill_valid_known_a, merge_fill_valid_o)
`endif

endmodule
