`include "ydm_assert.svh"

module ydm_addr_map
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input map_cfg_t map_cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte offset inside a piece does not take part
    input logic [AXI_ADDR_W-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CHAN_W-1:0] chan_o,
    output dram_addr_t addr_o,
    output logic out_of_range_o
);

  localparam int unsigned SEL_W = 1 << PIECE_POS_W;
  localparam int unsigned MB_SHIFT = 20;
  localparam logic [CHAN_W-1:0] CHAN_MASK = CHAN_W'(NUM_CHANNELS - 1);
  localparam int unsigned COL_LOW_W = 3;
  localparam int unsigned COL_HIGH_W = COL_W - COL_LOW_W;
  localparam logic [COL_HIGH_W-1:0] COLHI_MASK = '1;

  logic [SEL_W-1:0] piece_bits;
  logic [SEL_W-1:0] row_source;
  /* verilator lint_off UNUSEDSIGNAL */
  // shifted copies of the piece address, only the low bits are fields
  logic [SEL_W-1:0] row_field;
  logic [SEL_W-1:0] col_field;
  logic [SEL_W-1:0] colhi_field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COL_W-1:0] col;
  logic above_size;
  logic check_col;
  logic [MAP_CHAN_BITS-1:0] chan_bits;
  logic [BANK_W-1:0] bank_bits;
  logic [BANK_W-1:0] hash_bits;
  logic [BANK_W-1:0] bank;

  // positions past the top of the piece address read as zero
  assign piece_bits = SEL_W'(addr_i[AXI_ADDR_W-1:PIECE_OFS_W]);

  // channel
  for (genvar i = 0; i < MAP_CHAN_BITS; i++) begin : g_chan
    assign chan_bits[i] = piece_bits[map_cfg_i.chan_pos[i]];
  end

  // unused channel bits are masked off in builds with fewer channels
  assign chan_o = CHAN_W'(chan_bits) & CHAN_MASK;

  // bank group and bank, bit 3..0 is {bg1, bg0, ba1, ba0}
  for (genvar i = 0; i < BA_W; i++) begin : g_ba
    assign bank_bits[i] = piece_bits[map_cfg_i.ba_pos[i]];
  end
  for (genvar i = 0; i < BG_W; i++) begin : g_bg
    assign bank_bits[BA_W+i] = piece_bits[map_cfg_i.bg_pos[i]];
  end

  // xor hashing
  for (genvar k = 0; k < BANK_W; k++) begin : g_hash
    assign hash_bits[k] = map_cfg_i.xor_en[k] & piece_bits[map_cfg_i.xor_pos[k]];
  end
  assign bank = bank_bits ^ hash_bits;

  // row and column fields
  // with ecc on, the row field reads the column bits 5:3 positions as zero
  assign row_source = map_cfg_i.ecc_en ? piece_bits & ~(SEL_W'(COLHI_MASK) << map_cfg_i.colhi_pos)
                                      : piece_bits;
  assign row_field = row_source >> map_cfg_i.row_pos;
  assign col_field = piece_bits >> map_cfg_i.col_pos;
  assign colhi_field = piece_bits >> map_cfg_i.colhi_pos;

  // with ecc on, column bits 5:3 have a position of their own
  always_comb begin
    col = col_field[COL_W-1:0];
    if (map_cfg_i.ecc_en) begin
      col[COL_W-1:COL_LOW_W] = colhi_field[COL_HIGH_W-1:0];
    end
  end

  assign addr_o.row = row_field[ROW_W-1:0];
  assign addr_o.bg = bank[BANK_W-1:BA_W];
  assign addr_o.ba = bank[BA_W-1:0];
  assign addr_o.col = col;

  // range check on whole megabytes
  assign above_size = MEM_SIZE_W'(addr_i[AXI_ADDR_W-1:MB_SHIFT]) >= map_cfg_i.mem_size_mb;

  // columns 56 to 63 hold check bytes when ecc is on
  assign check_col = map_cfg_i.ecc_en && (&col[COL_W-1:COL_LOW_W]);

  assign out_of_range_o = above_size || check_col;

  `YDM_ASSERT_INIT(chan_count_a, NUM_CHANNELS == 1 || NUM_CHANNELS == 2 || NUM_CHANNELS == 4)

endmodule
