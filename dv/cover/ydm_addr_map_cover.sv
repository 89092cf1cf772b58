module ydm_addr_map_cover
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the memory size is seen through out_of_range_o
    input map_cfg_t map_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [AXI_ADDR_W-1:0] addr_i,
    input logic [CHAN_W-1:0] chan_o,
    input dram_addr_t addr_o,
    input logic out_of_range_o
);

  // reset positions of the MAP registers
  localparam logic [PIECE_POS_W-1:0] ResetChan0 = 10;
  localparam logic [PIECE_POS_W-1:0] ResetChan1 = 11;
  localparam logic [PIECE_POS_W-1:0] ResetBg0 = 6;
  localparam logic [PIECE_POS_W-1:0] ResetBg1 = 7;
  localparam logic [PIECE_POS_W-1:0] ResetBa0 = 8;
  localparam logic [PIECE_POS_W-1:0] ResetBa1 = 9;
  localparam logic [PIECE_POS_W-1:0] ResetRow = PIECE_POS_W'(10 + $clog2(NUM_CHANNELS));

  localparam int unsigned NumPositions = 1 << PIECE_POS_W;

  // the module has no clock, so every point is an immediate cover on its ports
  logic [NumPositions-1:0] piece;
  logic                    mapped;
  logic [      BANK_W-1:0] bank;
  logic [      BANK_W-1:0] source;

  assign piece  = NumPositions'(addr_i >> PIECE_OFS_W);
  assign mapped = !out_of_range_o;
  assign bank   = {addr_o.bg, addr_o.ba};

  always_comb begin
    for (int b = 0; b < BANK_W; b++) begin
      source[b] = piece[map_cfg_i.xor_pos[b]];
    end
  end

  // fields moved from their reset positions
  always_comb begin
    chan_pos0_c :
    cover (mapped && (map_cfg_i.chan_pos[0] != ResetChan0) && piece[map_cfg_i.chan_pos[0]]
        && chan_o[0]);
    chan_pos1_c :
    cover (mapped && (map_cfg_i.chan_pos[1] != ResetChan1) && piece[map_cfg_i.chan_pos[1]]
        && chan_o[1]);
    bg_pos0_c :
    cover (mapped && (map_cfg_i.bg_pos[0] != ResetBg0) && piece[map_cfg_i.bg_pos[0]]
        && !map_cfg_i.xor_en[2] && bank[2]);
    bg_pos1_c :
    cover (mapped && (map_cfg_i.bg_pos[1] != ResetBg1) && piece[map_cfg_i.bg_pos[1]]
        && !map_cfg_i.xor_en[3] && bank[3]);
    ba_pos0_c :
    cover (mapped && (map_cfg_i.ba_pos[0] != ResetBa0) && piece[map_cfg_i.ba_pos[0]]
        && !map_cfg_i.xor_en[0] && bank[0]);
    ba_pos1_c :
    cover (mapped && (map_cfg_i.ba_pos[1] != ResetBa1) && piece[map_cfg_i.ba_pos[1]]
        && !map_cfg_i.xor_en[1] && bank[1]);
    col_pos_c : cover (mapped && (map_cfg_i.col_pos != '0) && (addr_o.col != '0));
    row_pos_c : cover (mapped && (map_cfg_i.row_pos != ResetRow) && (addr_o.row != '0));
  end

  // hashing on and off, with the hash source bit set
  always_comb begin
    xor_on0_c : cover (mapped && map_cfg_i.xor_en[0] && source[0]);
    xor_on1_c : cover (mapped && map_cfg_i.xor_en[1] && source[1]);
    xor_on2_c : cover (mapped && map_cfg_i.xor_en[2] && source[2]);
    xor_on3_c : cover (mapped && map_cfg_i.xor_en[3] && source[3]);
    xor_off0_c : cover (mapped && !map_cfg_i.xor_en[0] && source[0]);
    xor_off1_c : cover (mapped && !map_cfg_i.xor_en[1] && source[1]);
    xor_off2_c : cover (mapped && !map_cfg_i.xor_en[2] && source[2]);
    xor_off3_c : cover (mapped && !map_cfg_i.xor_en[3] && source[3]);
  end

endmodule

bind ydm_addr_map ydm_addr_map_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cover (
    .map_cfg_i     (map_cfg_i),
    .addr_i        (addr_i),
    .chan_o        (chan_o),
    .addr_o        (addr_o),
    .out_of_range_o(out_of_range_o)
);
