package ydm_port_pkg;

  import ydm_pkg::*;

  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned LANE_W = 5;

  // beats of one piece, or of a whole error burst
  typedef struct packed {
    logic [PIECE_OFS_W-1:0] offset;
    logic [AXI_SIZE_W-1:0]  size;
    logic [PIECE_OFS_W-1:0] wrap_mask;
    logic [AXI_LEN_W-1:0]   beats_m1;
    logic [LANE_W-1:0]      lane_lo;
    logic                   last;
    logic                   error;
  } piece_walk_t;

  // what the r sequencer needs of a read tag
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    axi_resp_e              resp;
    logic                   zero;
    logic [PIECE_OFS_W-1:0] offset;
    logic [AXI_SIZE_W-1:0]  size;
    logic [PIECE_OFS_W-1:0] wrap_mask;
    logic [AXI_LEN_W-1:0]   beats_m1;
    logic                   last;
  } rd_walk_t;

  // write staging line descriptor
  typedef struct packed {
    logic [CHAN_W-1:0]      chan;
    dram_addr_t             addr;
    logic [AXI_QOS_W-1:0]   qos;
    logic [AXI_ID_W-1:0]    id;
    logic                   drop;
    axi_resp_e              resp;
    logic                   last;
    logic [PIECE_OFS_W-1:0] offset;
    logic [AXI_SIZE_W-1:0]  size;
    logic [PIECE_OFS_W-1:0] wrap_mask;
    logic [AXI_LEN_W-1:0]   beats_m1;
    logic [LANE_W-1:0]      lane_lo;
  } wr_desc_t;

  // byte offset of the next beat inside a piece, wrapping under the mask
  function automatic logic [PIECE_OFS_W-1:0] next_offset(logic [PIECE_OFS_W-1:0] offset,
                                                         logic [AXI_SIZE_W-1:0] size,
                                                         logic [PIECE_OFS_W-1:0] wrap_mask);
    logic [PIECE_OFS_W-1:0] sum;
    sum = offset + (PIECE_OFS_W'(1) << size);
    return (offset & ~wrap_mask) | (sum & wrap_mask);
  endfunction

  // bytes at or above a position
  function automatic logic [PIECE_BYTES-1:0] bytes_from(logic [PIECE_OFS_W-1:0] pos);
    return {PIECE_BYTES{1'b1}} << pos;
  endfunction

  // bytes at or below a position
  function automatic logic [PIECE_BYTES-1:0] bytes_upto(logic [PIECE_OFS_W-1:0] pos);
    return {PIECE_BYTES{1'b1}} >> (PIECE_OFS_W'(PIECE_BYTES - 1) - pos);
  endfunction

  function automatic axi_resp_e worse_resp(axi_resp_e a, axi_resp_e b);
    return (a > b) ? a : b;
  endfunction

endpackage
