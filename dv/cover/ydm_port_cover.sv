module ydm_port_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input axi_ax_t aw_i,
    input logic aw_fire_i,
    input axi_ax_t ar_i,
    input logic ar_fire_i,
    input logic w_fire_i,
    input logic w_last_i
);

  function automatic logic [3:0] wrap_bits(axi_ax_t ax);
    logic [3:0] bits;
    bits = '0;
    if (ax.burst == BURST_WRAP) begin
      bits[0] = ax.len == 8'd1;
      bits[1] = ax.len == 8'd3;
      bits[2] = ax.len == 8'd7;
      bits[3] = ax.len == 8'd15;
    end
    return bits;
  endfunction

  // every burst type and size on either address channel, written out because cover
  // statements in a generate loop share one coverage point
  logic [2:0][5:0] burst_size;
  logic [3:0] wrap_length;

  always_comb begin
    burst_size = '0;
    wrap_length = '0;
    if (aw_fire_i) begin
      burst_size[aw_i.burst][aw_i.size] = (aw_i.burst != BURST_RSVD) && (aw_i.size < 3'd6);
      wrap_length = wrap_bits(aw_i);
    end
    if (ar_fire_i) begin
      burst_size[ar_i.burst][ar_i.size] = (ar_i.burst != BURST_RSVD) && (ar_i.size < 3'd6);
      wrap_length |= wrap_bits(ar_i);
    end
  end

  fixed_size0_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[0][0]);
  fixed_size1_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[0][1]);
  fixed_size2_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[0][2]);
  fixed_size3_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[0][3]);
  fixed_size4_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[0][4]);
  fixed_size5_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[0][5]);
  incr_size0_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[1][0]);
  incr_size1_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[1][1]);
  incr_size2_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[1][2]);
  incr_size3_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[1][3]);
  incr_size4_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[1][4]);
  incr_size5_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[1][5]);
  wrap_size0_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[2][0]);
  wrap_size1_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[2][1]);
  wrap_size2_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[2][2]);
  wrap_size3_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[2][3]);
  wrap_size4_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[2][4]);
  wrap_size5_c: cover property (@(posedge clk_i) disable iff (!rst_ni) burst_size[2][5]);
  wrap_length2_c: cover property (@(posedge clk_i) disable iff (!rst_ni) wrap_length[0]);
  wrap_length4_c: cover property (@(posedge clk_i) disable iff (!rst_ni) wrap_length[1]);
  wrap_length8_c: cover property (@(posedge clk_i) disable iff (!rst_ni) wrap_length[2]);
  wrap_length16_c: cover property (@(posedge clk_i) disable iff (!rst_ni) wrap_length[3]);

  // reset asserted between the first and the last beat of a write burst
  logic w_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q <= 1'b0;
    end else if (w_fire_i) begin
      w_open_q <= !w_last_i;
    end
  end

  // Sampled values before the first reset are the random initial state, so that reset is
  // not counted. The flag is set by a plain always block to keep its declared initial value.
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  reset_half_burst_c: cover property (@(posedge clk_i)
      reset_seen && !rst_ni && $past(rst_ni) && $past(w_open_q));

endmodule

bind ydm_port ydm_port_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .aw_i     (aw_i),
    .aw_fire_i(awvalid_i && awready_o),
    .ar_i     (ar_i),
    .ar_fire_i(arvalid_i && arready_o),
    .w_fire_i (wvalid_i && wready_o),
    .w_last_i (w_i.last)
);
