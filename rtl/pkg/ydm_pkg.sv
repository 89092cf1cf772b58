package ydm_pkg;

  // axi
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_MAX_SIZE = 5;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2,
    BURST_RSVD  = 2'd3
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // one type for AW and AR
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [AXI_QOS_W-1:0]  qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
  } axi_r_t;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // pieces
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned PIECE_W = PIECE_BYTES * 8;
  localparam int unsigned PIECE_OFS_W = 6;
  localparam int unsigned PIECE_ADDR_W = AXI_ADDR_W - PIECE_OFS_W;
  localparam int unsigned PIECE_POS_W = 6;

  // device organisation
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned NUM_BG = 4;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BA_W = 2;
  localparam int unsigned ROW_W = 18;
  localparam int unsigned COL_W = 6;
  localparam int unsigned MR_ADDR_W = 8;
  localparam int unsigned MR_DATA_W = 8;

  // build limits
  localparam int unsigned MAX_CHANNELS = 4;
  localparam int unsigned CHAN_W = 2;
  localparam int unsigned MAX_PORTS = 6;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned PTAGS = 64;
  localparam int unsigned PTAG_W = 6;
  localparam int unsigned RB_DEPTH = 64;
  localparam int unsigned RB_IDX_W = 6;
  localparam int unsigned STAGE_LINES = 4;
  localparam int unsigned STAGE_W = 2;
  localparam int unsigned MAX_RDQ = 64;
  localparam int unsigned MAX_WRQ = 48;
  localparam int unsigned RDQ_IDX_W = 6;
  localparam int unsigned WRQ_IDX_W = 6;
  localparam int unsigned SEQ_W = 14;
  localparam int unsigned NUM_POINTS = 4;
  localparam int unsigned POINT_W = 2;

  // phy data lanes
  localparam int unsigned PHY_DATA_W = 256;
  localparam int unsigned PHY_MASK_W = PHY_DATA_W / 8;
  localparam int unsigned PHY_ORDER_DEPTH = 64;

  // flop copies of the read fill's valid, one for the owner and flags and one per 64 data bits
  localparam int unsigned RB_FILL_COPIES = 1 + PIECE_W / 64;

  // channel-local device address, bank index is {bg, ba}
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [BG_W-1:0]  bg;
    logic [BA_W-1:0]  ba;
    logic [COL_W-1:0] col;
  } dram_addr_t;

  // inline ecc, a group is the eight data pieces that share one check piece
  localparam int unsigned ECC_COLHI_W = 3;
  localparam int unsigned ECC_LINE_W = 4;
  localparam int unsigned ECC_WORDS = 8;
  localparam int unsigned ECC_WORD_W = 64;
  localparam int unsigned ECC_WORD_IDX_W = 3;
  localparam int unsigned ECC_LINES = 16;
  localparam int unsigned ECC_SYNDROME_W = 8;
  localparam int unsigned ECC_COUNT_W = 4;

  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [ECC_COLHI_W-1:0] colhi;
  } ecc_group_t;

  // a check rd and the cache line it fills
  typedef struct packed {
    logic                  valid;
    ecc_group_t            group;
    logic [ECC_LINE_W-1:0] line;
  } ecc_alloc_t;

  // ecc side of a command slot, all zero with ecc off
  // A RD is a check RD when check is set and a data RD otherwise, and a WR with check set is a
  // check WR. need holds the words that the read or fill reports, hit marks a data RD whose
  // entry issued no check RD of its own.
  typedef struct packed {
    logic                  check;
    logic                  fill;
    logic                  hit;
    logic [ECC_LINE_W-1:0] line;
    logic [ECC_WORDS-1:0]  need;
  } ecc_slot_t;

  // check wr payload, byte k of the check piece in bits 8k + 7 to 8k, enable set where written
  typedef struct packed {
    logic [PIECE_BYTES-1:0] enable;
    logic [PIECE_W-1:0]     data;
  } ecc_wr_t;

  // first-error log entry
  typedef struct packed {
    dram_addr_t                addr;
    logic [ECC_WORD_IDX_W-1:0] word;
    logic [ECC_SYNDROME_W-1:0] syndrome;
    logic                      uncorrectable;
    logic                      fill;
  } ecc_log_t;

  // ecc events of one channel in one cycle
  typedef struct packed {
    logic [ECC_COUNT_W-1:0] corrected;
    logic [ECC_COUNT_W-1:0] uncorrectable;
    logic                   check_rd;
    logic                   cache_hit;
    logic                   check_wr;
    logic                   log;
    ecc_log_t               entry;
  } ecc_event_t;

  typedef struct packed {
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] check_rds;
    logic [31:0] cache_hits;
    logic [31:0] check_wrs;
  } ecc_counters_t;

  // read piece at the head of a port's read stream
  typedef struct packed {
    logic [CHAN_W-1:0]      chan;
    dram_addr_t             addr;
    logic [PIECE_BYTES-1:0] need;
    logic [PTAG_W-1:0]      ptag;
    logic [AXI_QOS_W-1:0]   qos;
  } rd_piece_t;

  // write piece at the head of a port's write stream
  typedef struct packed {
    logic [CHAN_W-1:0]      chan;
    dram_addr_t             addr;
    logic [PIECE_BYTES-1:0] mask;
    logic [AXI_QOS_W-1:0]   qos;
  } wr_piece_t;

  // write data of a granted piece, registered by the port in the cycle after the grant
  typedef struct packed {
    logic [PIECE_W-1:0]     data;
    logic [PIECE_BYTES-1:0] strb;
  } wr_line_t;

  // registered grant, entering insertion stage 1
  typedef struct packed {
    logic                   is_write;
    logic [PORT_W-1:0]      port;
    dram_addr_t             addr;
    logic [PIECE_BYTES-1:0] mask;
    logic [PTAG_W-1:0]      ptag;
    logic [RB_IDX_W-1:0]    line;
    logic [AXI_QOS_W-1:0]   qos;
  } ins_req_t;

  // return buffer line owner
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [PTAG_W-1:0]   ptag;
    logic [RB_IDX_W-1:0] line;
  } rb_owner_t;

  // commands
  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PREA  = 4'd5,
    CMD_REFPB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_MRW   = 4'd8,
    CMD_MRR   = 4'd9,
    CMD_MPC   = 4'd10,
    CMD_PDE   = 4'd11,
    CMD_PDX   = 4'd12,
    CMD_SRE   = 4'd13,
    CMD_SRX   = 4'd14
  } cmd_e;

  // one command slot at the phy interface
  typedef struct packed {
    logic                 valid;
    cmd_e                 cmd;
    logic [BG_W-1:0]      bg;
    logic [BA_W-1:0]      ba;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
  } phy_cmd_t;

  // slot command inside the channel, with what the data paths need
  typedef struct packed {
    phy_cmd_t             cmd;
    rb_owner_t            owner;
    logic [WRQ_IDX_W-1:0] slot;
  } slot_cmd_t;

  typedef enum logic [1:0] {
    RATIO_16 = 2'd0,
    RATIO_8  = 2'd1,
    RATIO_4  = 2'd2
  } ratio_e;

  // timing set, every value in controller cycles of its operating point
  typedef struct packed {
    logic [7:0]  t_rcd;
    logic [7:0]  t_rp;
    logic [7:0]  t_rpab;
    logic [7:0]  t_ras;
    logic [7:0]  t_rc;
    logic [7:0]  t_rrd;
    logic [7:0]  t_faw;
    logic [7:0]  t_ccd_s;
    logic [7:0]  t_ccd_l;
    logic [7:0]  t_wtr_s;
    logic [7:0]  t_wtr_l;
    logic [7:0]  t_rtw;
    logic [7:0]  t_wr;
    logic [7:0]  t_rtp;
    logic [7:0]  t_ppd;
    logic [7:0]  t_rfcpb;
    logic [7:0]  t_rfcab;
    logic [7:0]  t_pbr2act;
    logic [7:0]  t_pbr2pbr;
    logic [7:0]  t_mrw;
    logic [7:0]  t_mrr;
    logic [7:0]  t_mrd;
    logic [7:0]  t_xp;
    logic [7:0]  t_cke;
    logic [9:0]  t_xsr;
    logic [7:0]  t_sr;
    logic [15:0] t_refi;
    logic [5:0]  rl;
    logic [5:0]  wl;
    ratio_e      ratio;
  } timing_set_t;

  // address map, positions count piece address bits (byte address bit 6 is position 0)
  localparam int unsigned MAP_CHAN_BITS = 2;
  localparam int unsigned MEM_SIZE_W = 21;

  // ECC_CTRL sits in the map because every port and channel receives the map
  typedef struct packed {
    logic                                      ecc_en;
    logic [PIECE_POS_W-1:0]                    colhi_pos;
    logic [MAP_CHAN_BITS-1:0][PIECE_POS_W-1:0] chan_pos;
    logic [BG_W-1:0][PIECE_POS_W-1:0]          bg_pos;
    logic [BA_W-1:0][PIECE_POS_W-1:0]          ba_pos;
    logic [PIECE_POS_W-1:0]                    col_pos;
    logic [PIECE_POS_W-1:0]                    row_pos;
    logic [BANK_W-1:0]                         xor_en;
    logic [BANK_W-1:0][PIECE_POS_W-1:0]        xor_pos;
    logic [MEM_SIZE_W-1:0]                     mem_size_mb;
  } map_cfg_t;

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } page_policy_e;

  typedef struct packed {
    logic [RDQ_IDX_W:0] wr_high_wm;
    logic [RDQ_IDX_W:0] wr_low_wm;
    logic [5:0]         min_batch;
    logic [11:0]        age_cap;
    page_policy_e       page_policy;
    logic [7:0]         page_timeout;
    logic [7:0]         page_timeout_min;
    logic [7:0]         page_timeout_max;
    logic               fast_act_en;
  } sched_cfg_t;

  typedef struct packed {
    logic                enable;
    logic                per_bank;
    logic [5:0]          postpone_limit;
    logic [3:0]          pullin_limit;
    logic [15:0]         fallback_cycles;
    logic [5:0]          paydown_threshold;
    logic                temp_enable;
    logic [23:0]         temp_interval;
    logic [MR_ADDR_W-1:0] temp_mr_addr;
    logic [MR_DATA_W-1:0] temp_mask;
    logic [2:0]          temp_shift;
    logic [7:0][2:0]     derate;
    logic                cal_enable;
    logic [23:0]         cal_interval;
    logic [5:0]          cal_seq_entry;
  } refresh_cfg_t;

  typedef struct packed {
    logic        pd_enable;
    logic [15:0] pd_idle;
    logic        sr_enable;
    logic [19:0] sr_idle;
  } power_cfg_t;

  typedef struct packed {
    logic [11:0] upd_window;
    logic [15:0] lock_timeout;
  } phy_cfg_t;

  typedef struct packed {
    logic       interleave_dis;
    logic [6:0] rb_quota;
    logic [7:0] age_limit;
  } port_cfg_t;

  // sequence table and entry points
  localparam int unsigned SEQ_DEPTH = 64;
  localparam int unsigned SEQ_IDX_W = 6;

  typedef enum logic [3:0] {
    OP_CMD     = 4'd0,
    OP_WAIT    = 4'd1,
    OP_WAIT_T  = 4'd2,
    OP_BLOCK   = 4'd3,
    OP_RELEASE = 4'd4,
    OP_DRAIN   = 4'd5,
    OP_HOLD    = 4'd6,
    OP_PREA    = 4'd7,
    OP_REFAB   = 4'd8,
    OP_FREQ    = 4'd9,
    OP_PHYINIT = 4'd10,
    OP_LOAD    = 4'd11,
    OP_POWER   = 4'd12,
    OP_JOIN    = 4'd13,
    OP_END     = 4'd15
  } seq_op_e;

  typedef struct packed {
    seq_op_e              op;
    cmd_e                 cmd;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    logic [7:0]           wait_cycles;
  } seq_instr_t;

  typedef enum logic [2:0] {
    SEQ_INIT   = 3'd0,
    SEQ_SWITCH = 3'd1,
    SEQ_PDE    = 3'd2,
    SEQ_PDX    = 3'd3,
    SEQ_SRE    = 3'd4,
    SEQ_SRX    = 3'd5
  } seq_entry_e;

  localparam int unsigned NUM_SEQ_ENTRIES = 6;

  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_PD     = 2'd1,
    PWR_SR     = 2'd2
  } power_e;

  // inline ecc
  localparam int unsigned FILL_LINES_W = 4;
  localparam int unsigned INIT_ROWS_W = ROW_W + 1;
  localparam int unsigned CHECK_BIT_W = 3;

  typedef struct packed {
    logic                   arm;
    logic                   two_bits;
    logic [CHAN_W-1:0]      channel;
    logic [CHECK_BIT_W-1:0] bit_a;
    logic [CHECK_BIT_W-1:0] bit_b;
  } ecc_inject_t;

  typedef struct packed {
    logic [FILL_LINES_W-1:0] fill_lines;
    logic [INIT_ROWS_W-1:0]  init_rows;
    ecc_inject_t             inject;
  } ecc_cfg_t;

  // everything the register block hands to the datapath
  typedef struct packed {
    timing_set_t [NUM_POINTS-1:0]                 tset;
    map_cfg_t                                     map;
    sched_cfg_t                                   sched;
    refresh_cfg_t                                 refresh;
    power_cfg_t                                   power;
    phy_cfg_t                                     phy;
    port_cfg_t [MAX_PORTS-1:0]                    port;
    logic [NUM_SEQ_ENTRIES-1:0][SEQ_IDX_W-1:0]    seq_entry;
    ecc_cfg_t                                     ecc;
  } ydm_cfg_t;

  // per-channel counters
  typedef struct packed {
    logic [31:0] cycles;
    logic [31:0] busy;
    logic [31:0] row_hits;
    logic [31:0] row_misses;
    logic [31:0] turnarounds;
    logic [31:0] rd_cas;
    logic [31:0] wr_cas;
    logic [31:0] acts;
    logic [31:0] refreshes;
    logic [31:0] updates;
    logic [31:0] rdq_occ_acc;
    logic [31:0] wrq_occ_acc;
    logic [7:0]  rdq_occ_peak;
    logic [7:0]  wrq_occ_peak;
    logic [7:0]  refresh_debt;
    logic [7:0]  refresh_debt_peak;
  } chan_counters_t;

  // per-channel status
  typedef struct packed {
    logic [POINT_W-1:0] point;
    power_e             power;
    logic               seq_busy;
    logic               init_done;
    logic               switch_ignored;
    logic               rdq_empty;
    logic               wrq_empty;
    logic               ref_limit_low;
  } chan_status_t;

  // only the bank fields of the address are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(dram_addr_t a);
    return {a.bg, a.ba};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Icarus reads this package for the gate-level check. It neither parses an assignment
  // pattern with member names nor elaborates a part-select of a struct member, so the group
  // is built field by field from a copy of the column. Column bits 2:0 select the data piece
  // inside its group.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ecc_group_t ecc_group_of(dram_addr_t a);
    logic       [COL_W-1:0] column;
    ecc_group_t             group;
    column      = a.col;
    group.bank  = {a.bg, a.ba};
    group.row   = a.row;
    group.colhi = column[COL_W-1-:ECC_COLHI_W];
    return group;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a check piece sits at column 56 + (c >> 3), so its low column bits name the group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ecc_group_t ecc_check_group_of(dram_addr_t a);
    logic       [COL_W-1:0] column;
    ecc_group_t             group;
    column      = a.col;
    group.bank  = {a.bg, a.ba};
    group.row   = a.row;
    group.colhi = column[ECC_COLHI_W-1:0];
    return group;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [3:0] burst_cycles(ratio_e r);
    unique case (r)
      RATIO_16: return 4'd2;
      RATIO_8:  return 4'd4;
      default:  return 4'd8;
    endcase
  endfunction

endpackage
