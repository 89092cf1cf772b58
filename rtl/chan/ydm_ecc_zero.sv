`include "ydm_assert.svh"

module ydm_ecc_zero
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [INIT_ROWS_W-1:0] init_rows_i,
    input logic init_start_i,
    input logic seq_busy_i,
    input logic wr_empty_i,
    output logic req_valid_o,
    output dram_addr_t req_addr_o,
    input logic req_gnt_i,
    output logic busy_o
);

  localparam int unsigned SETTLE = 2;
  localparam logic [ECC_COLHI_W-1:0] LAST_COLHI = ECC_COLHI_W'(6);
  localparam logic [INIT_ROWS_W-1:0] ALL_ROWS = INIT_ROWS_W'(2 ** ROW_W);

  typedef enum logic [1:0] {
    ZERO_IDLE,
    ZERO_ARMED,
    ZERO_STREAM,
    ZERO_DRAIN
  } zero_state_e;

  zero_state_e state_q;
  logic [ROW_W-1:0] last_row_q;
  logic [ECC_COLHI_W-1:0] col_low_q;
  logic [BANK_W-1:0] bank_q;
  logic [ECC_COLHI_W-1:0] colhi_q;
  logic [ROW_W-1:0] row_q;
  logic [SETTLE-1:0] settle_q;

  logic arm;
  logic [INIT_ROWS_W-1:0] rows;
  logic col_low_wrap;
  logic bank_wrap;
  logic colhi_wrap;
  logic last_piece;

  assign arm = init_start_i && enable_i && (init_rows_i != '0);
  assign rows = (init_rows_i > ALL_ROWS) ? ALL_ROWS : init_rows_i;

  // The column inside the group runs fastest so that a group's check WR can gather all eight
  // pieces, and the bank index runs with its bank group bits first so that neighbouring groups
  // sit in different bank groups.
  assign col_low_wrap = (col_low_q == '1);
  assign bank_wrap = col_low_wrap && (bank_q == '1);
  assign colhi_wrap = bank_wrap && (colhi_q == LAST_COLHI);
  assign last_piece = colhi_wrap && (row_q == last_row_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZERO_IDLE;
      last_row_q <= '0;
      col_low_q <= '0;
      bank_q <= '0;
      colhi_q <= '0;
      row_q <= '0;
    end else begin
      unique case (state_q)
        ZERO_IDLE: begin
          if (arm) begin
            state_q <= ZERO_ARMED;
            last_row_q <= ROW_W'(rows - 1'b1);
            col_low_q <= '0;
            bank_q <= '0;
            colhi_q <= '0;
            row_q <= '0;
          end
        end
        ZERO_ARMED: begin
          if (!seq_busy_i) begin
            state_q <= ZERO_STREAM;
          end
        end
        ZERO_STREAM: begin
          if (req_gnt_i) begin
            col_low_q <= col_low_q + 1'b1;
            if (col_low_wrap) begin
              bank_q <= bank_q + 1'b1;
            end
            if (bank_wrap) begin
              colhi_q <= colhi_wrap ? '0 : colhi_q + 1'b1;
            end
            if (colhi_wrap) begin
              row_q <= row_q + 1'b1;
            end
            if (last_piece) begin
              state_q <= ZERO_DRAIN;
            end
          end
        end
        default: begin
          if ((settle_q == '0) && wr_empty_i) begin
            state_q <= ZERO_IDLE;
          end
        end
      endcase
    end
  end

  // The last pieces are still in insertion for two cycles after their grant and not yet in the
  // write queue's count, so the end waits for them before it looks at an empty queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[SETTLE-2:0], req_gnt_i};
    end
  end

  assign req_valid_o = (state_q == ZERO_STREAM);
  assign busy_o = (state_q != ZERO_IDLE);

  always_comb begin
    req_addr_o = '0;
    req_addr_o.row = row_q;
    req_addr_o.bg = bank_q[BG_W-1:0];
    req_addr_o.ba = bank_q[BANK_W-1:BG_W];
    req_addr_o.col = {colhi_q, col_low_q};
  end

  // checks
  `YDM_ASSERT(gnt_with_req_a, req_gnt_i |-> req_valid_o)
  `YDM_ASSERT(data_column_a, req_valid_o |-> (colhi_q <= LAST_COLHI))
  `YDM_ASSERT(row_range_a, req_valid_o |-> (row_q <= last_row_q))
  `YDM_ASSERT(start_when_idle_a, arm |-> (state_q == ZERO_IDLE))
  `YDM_ASSERT(stream_after_sequence_a, req_valid_o |-> !seq_busy_i)
  `YDM_ASSERT(end_after_queue_a, ((state_q == ZERO_DRAIN) && !wr_empty_i) |=> busy_o)
  `YDM_ASSERT(end_after_insertion_a, ((state_q == ZERO_DRAIN) && (settle_q != '0)) |=> busy_o)
  `YDM_ASSERT_KNOWN(req_valid_known_a, req_valid_o)
  `YDM_ASSERT_KNOWN(busy_known_a, busy_o)

endmodule
