module ydm_port_arb_harness
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned CHANNEL_INDEX = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input port_cfg_t [MAX_PORTS-1:0] port_cfg_i,
    input logic [NUM_PORTS-1:0] rd_req_valid_i,
    input rd_piece_t [NUM_PORTS-1:0] rd_req_i,
    output logic [NUM_PORTS-1:0] rd_gnt_o,
    input logic [NUM_PORTS-1:0] wr_req_valid_i,
    input wr_piece_t [NUM_PORTS-1:0] wr_req_i,
    output logic [NUM_PORTS-1:0] wr_gnt_o,
    input logic ecc_en_i,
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

  // The reset seen by the arbiter stays low until the test has driven it low
  // once, so no check runs on the random state before the first reset.
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = rst_ni && reset_seen;

  ydm_port_arb #(
      .NUM_PORTS    (NUM_PORTS),
      .CHANNEL_INDEX(CHANNEL_INDEX)
  ) u_port_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_cfg_i     (port_cfg_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_gnt_o       (rd_gnt_o),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_i       (wr_req_i),
      .wr_gnt_o       (wr_gnt_o),
      .ecc_en_i       (ecc_en_i),
      .zero_valid_i   (1'b0),
      .zero_addr_i    ('0),
      .zero_gnt_o     (),
      .intake_block_i (intake_block_i),
      .rdq_ok_i       (rdq_ok_i),
      .wrq_ok_i       (wrq_ok_i),
      .rb_line_ok_i   (rb_line_ok_i),
      .rb_free_line_i (rb_free_line_i),
      .rb_quota_ok_i  (rb_quota_ok_i),
      .rb_alloc_o     (rb_alloc_o),
      .rb_alloc_port_o(rb_alloc_port_o),
      .reserve_ok_i   (reserve_ok_i),
      .reserve_line_i (reserve_line_i),
      .reserve_alloc_o(reserve_alloc_o),
      .ins_valid_o    (ins_valid_o),
      .ins_o          (ins_o),
      .ins_fill_o     (ins_fill_o),
      .ins_need_o     (ins_need_o),
      .fast_valid_o   (fast_valid_o),
      .fast_addr_o    (fast_addr_o)
  );

endmodule
