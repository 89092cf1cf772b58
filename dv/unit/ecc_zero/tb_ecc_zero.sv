// The zero fill stream as the channel connects it, through the port arbiter that registers
// its pieces, with the port streams blocked while the fill runs.
module tb_ecc_zero
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // settings and the channel around the stream
    input logic                   enable,
    input logic [INIT_ROWS_W-1:0] init_rows,
    input logic                   init_start,
    input logic                   seq_busy,
    input logic                   wr_empty,
    input logic                   wrq_ok,

    // one port write stream
    input  logic                   port_wr_valid,
    input  logic [PIECE_BYTES-1:0] port_wr_mask,
    output logic                   port_wr_gnt,

    // registered grant
    output logic                   ins_valid,
    output logic                   ins_is_write,
    output logic [     PORT_W-1:0] ins_port,
    output logic [      ROW_W-1:0] ins_row,
    output logic [     BANK_W-1:0] ins_bank,
    output logic [      COL_W-1:0] ins_col,
    output logic [PIECE_BYTES-1:0] ins_mask,
    output logic                   busy
);

  localparam int unsigned NUM_PORTS = 2;

  // The reset seen by the design stays low until the test has driven it low
  // once, so no check runs on the random state before the first reset.
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = rst_ni && reset_seen;

  logic zero_valid;
  logic zero_gnt;
  dram_addr_t zero_addr;
  ins_req_t ins;
  wr_piece_t [NUM_PORTS-1:0] wr_req;
  logic [NUM_PORTS-1:0] wr_gnt;

  always_comb begin
    wr_req = '0;
    wr_req[0].addr.row = ROW_W'(1);
    wr_req[0].mask = port_wr_mask;
  end

  ydm_ecc_zero u_zero (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .init_rows_i (init_rows),
      .init_start_i(init_start),
      .seq_busy_i  (seq_busy),
      .wr_empty_i  (wr_empty),
      .req_valid_o (zero_valid),
      .req_addr_o  (zero_addr),
      .req_gnt_i   (zero_gnt),
      .busy_o      (busy)
  );

  ydm_port_arb #(
      .NUM_PORTS    (NUM_PORTS),
      .CHANNEL_INDEX(0)
  ) u_port_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_cfg_i     ('0),
      .rd_req_valid_i ('0),
      .rd_req_i       ('0),
      .rd_gnt_o       (),
      .wr_req_valid_i ({1'b0, port_wr_valid}),
      .wr_req_i       (wr_req),
      .wr_gnt_o       (wr_gnt),
      .zero_valid_i   (zero_valid),
      .zero_addr_i    (zero_addr),
      .zero_gnt_o     (zero_gnt),
      .intake_block_i (busy),
      .rdq_ok_i       (1'b1),
      .wrq_ok_i       (wrq_ok),
      .rb_line_ok_i   (1'b1),
      .rb_free_line_i ('0),
      .rb_quota_ok_i  ('1),
      .rb_alloc_o     (),
      .rb_alloc_port_o(),
      .ins_valid_o    (ins_valid),
      .ins_o          (ins),
      .fast_valid_o   (),
      .fast_addr_o    ()
  );

  assign port_wr_gnt = wr_gnt[0];
  assign ins_is_write = ins.is_write;
  assign ins_port = ins.port;
  assign ins_row = ins.addr.row;
  assign ins_bank = {ins.addr.bg, ins.addr.ba};
  assign ins_col = ins.addr.col;
  assign ins_mask = ins.mask;

endmodule
