`include "ydm_assert.svh"

module ydm_regs
  import ydm_pkg::*;
  import ydm_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48
) (
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    // protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic irq_o,
    output ydm_cfg_t cfg_o,
    output logic [SEQ_DEPTH-1:0][31:0] seq_table_o,
    input logic cfg_state_i,
    output logic init_req_o,
    output logic switch_req_o,
    output logic [POINT_W-1:0] switch_point_o,
    output logic drain_req_o,
    output logic snapshot_o,
    output logic counter_clear_o,
    input logic switch_busy_i,
    input logic switch_ignored_i,
    input logic [POINT_W-1:0] cur_point_i,
    input chan_status_t [NUM_CHANNELS-1:0] status_i,
    input chan_counters_t [NUM_CHANNELS-1:0] counters_i,
    input logic [NUM_CHANNELS-1:0] ecc_uncorrectable_i,
    input logic [NUM_CHANNELS-1:0] ecc_inject_done_i,
    input ecc_counters_t [NUM_CHANNELS-1:0] ecc_counters_i,
    input logic [NUM_CHANNELS-1:0] ecc_log_i,
    input ecc_log_t [NUM_CHANNELS-1:0] ecc_log_entry_i
);

  localparam int unsigned CHAN_SEL_W = 2;

  // words per block
  localparam int unsigned TSET_WORDS = 8;
  localparam int unsigned MAP_WORDS = 6;
  localparam int unsigned SCHED_WORDS = 3;
  localparam int unsigned REFRESH_WORDS = 6;
  localparam int unsigned POWER_WORDS = 3;
  localparam int unsigned PHY_WORD0 = 4;
  localparam int unsigned PHY_WORDS = 2;
  localparam int unsigned SEQ_ENTRY_WORDS = 2;
  localparam int unsigned CNT_WORDS = 14;
  localparam int unsigned ECC_REG_WORDS = 4;
  localparam int unsigned ECC_STATIC_WORDS = 3;
  localparam int unsigned ECC_LOG_WORD0 = 8;
  localparam int unsigned ECC_CNT_WORDS = 5;

  // 64-byte block numbers, paddr[15:6]
  localparam int unsigned BLK_W = APB_ADDR_W - 6;
  localparam logic [BLK_W-1:0] BLK_CTRL = BLK_W'('h000 >> 6);
  localparam logic [BLK_W-1:0] BLK_TSET = BLK_W'('h100 >> 6);
  localparam logic [BLK_W-1:0] BLK_MAP = BLK_W'('h200 >> 6);
  localparam logic [BLK_W-1:0] BLK_PORT = BLK_W'('h240 >> 6);
  localparam logic [BLK_W-1:0] BLK_SCHED = BLK_W'('h280 >> 6);
  localparam logic [BLK_W-1:0] BLK_REFRESH = BLK_W'('h2C0 >> 6);
  localparam logic [BLK_W-1:0] BLK_POWER = BLK_W'('h300 >> 6);
  localparam logic [BLK_W-1:0] BLK_SEQ_ENTRY = BLK_W'('h340 >> 6);
  localparam logic [BLK_W-1:0] BLK_ECC = BLK_W'('h380 >> 6);
  localparam logic [BLK_W-1:0] BLK_SEQ = BLK_W'('h400 >> 6);
  localparam logic [BLK_W-1:0] BLK_CNT = BLK_W'('h1000 >> 6);
  localparam logic [BLK_W-1:0] BLK_ECC_CNT = BLK_W'('h0800 >> 6);

  // words of the control block
  localparam logic [WORD_IDX_W-1:0] W_CTRL = 4'h0;
  localparam logic [WORD_IDX_W-1:0] W_STATUS = 4'h1;
  localparam logic [WORD_IDX_W-1:0] W_IRQ_ENABLE = 4'h2;
  localparam logic [WORD_IDX_W-1:0] W_IRQ_STATUS = 4'h3;
  localparam logic [WORD_IDX_W-1:0] W_BUILD = 4'h4;
  localparam logic [WORD_IDX_W-1:0] W_CHAN_STATUS = 4'h8;

  // words of the ecc block
  localparam logic [WORD_IDX_W-1:0] W_ECC_CTRL = 4'h0;
  localparam logic [WORD_IDX_W-1:0] W_ECC_INJECT = 4'h3;

  // control and interrupt bits
  localparam int unsigned CTRL_INIT = 0;
  localparam int unsigned CTRL_SWITCH = 1;
  localparam int unsigned CTRL_DRAIN = 2;
  localparam int unsigned CTRL_SNAPSHOT = 3;
  localparam int unsigned CTRL_CLEAR = 4;
  localparam int unsigned CTRL_POINT = 8;
  localparam int unsigned STATUS_IGNORED = 2;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_IGNORED = 1;
  localparam int unsigned IRQ_ECC = 2;
  localparam int unsigned NUM_IRQS = 3;

  typedef enum logic [3:0] {
    RB_NONE,
    RB_CTRL,
    RB_TSET,
    RB_MAP,
    RB_PORT,
    RB_SCHED,
    RB_REFRESH,
    RB_POWER,
    RB_PHY,
    RB_SEQ_ENTRY,
    RB_SEQ,
    RB_CNT,
    RB_ECC,
    RB_ECC_LOG,
    RB_ECC_CNT
  } reg_block_e;

  // decoded access, registered in the setup phase
  typedef struct packed {
    reg_block_e            block;
    logic [WORD_IDX_W-1:0] word;
    logic [POINT_W-1:0]    point;
    logic [SEQ_IDX_W-1:0]  index;
    logic                  static_reg;
  } decode_t;

  // reset values
  localparam int unsigned ROW_POS_RESET = 10 + $clog2(NUM_CHANNELS);

  localparam timing_set_t TSET_RESET = '{
      t_rcd: 8'd9,
      t_rp: 8'd9,
      t_rpab: 8'd11,
      t_ras: 8'd21,
      t_rc: 8'd30,
      t_rrd: 8'd3,
      t_faw: 8'd10,
      t_ccd_s: 8'd2,
      t_ccd_l: 8'd4,
      t_wtr_s: 8'd3,
      t_wtr_l: 8'd6,
      t_rtw: 8'd10,
      t_wr: 8'd17,
      t_rtp: 8'd4,
      t_ppd: 8'd2,
      t_rfcpb: 8'd68,
      t_rfcab: 8'd135,
      t_pbr2act: 8'd4,
      t_pbr2pbr: 8'd44,
      t_mrw: 8'd5,
      t_mrr: 8'd4,
      t_mrd: 8'd7,
      t_xp: 8'd4,
      t_cke: 8'd4,
      t_xsr: 10'd139,
      t_sr: 8'd8,
      t_refi: 16'd1872,
      rl: 6'd12,
      wl: 6'd6,
      ratio: RATIO_16
  };

  localparam map_cfg_t MAP_RESET = '{
      ecc_en: 1'b0,
      colhi_pos: PIECE_POS_W'(3),
      chan_pos: {PIECE_POS_W'(11), PIECE_POS_W'(10)},
      bg_pos: {PIECE_POS_W'(7), PIECE_POS_W'(6)},
      ba_pos: {PIECE_POS_W'(9), PIECE_POS_W'(8)},
      col_pos: PIECE_POS_W'(0),
      row_pos: PIECE_POS_W'(ROW_POS_RESET),
      xor_en: '0,
      xor_pos: {
        PIECE_POS_W'(ROW_POS_RESET + 3),
        PIECE_POS_W'(ROW_POS_RESET + 2),
        PIECE_POS_W'(ROW_POS_RESET + 1),
        PIECE_POS_W'(ROW_POS_RESET)
      },
      mem_size_mb: MEM_SIZE_W'(NUM_CHANNELS * 2048)
  };

  localparam port_cfg_t PORT_RESET = '{interleave_dis: 1'b0, rb_quota: 7'd0, age_limit: 8'd64};

  localparam sched_cfg_t SCHED_RESET = '{
      wr_high_wm: (RDQ_IDX_W + 1)'(WRQ_DEPTH * 3 / 4),
      wr_low_wm: (RDQ_IDX_W + 1)'(WRQ_DEPTH / 4),
      min_batch: 6'd8,
      age_cap: 12'd512,
      page_policy: PAGE_ADAPTIVE,
      page_timeout: 8'd16,
      page_timeout_min: 8'd4,
      page_timeout_max: 8'd64,
      fast_act_en: 1'b1
  };

  localparam refresh_cfg_t REFRESH_RESET = '{
      enable: 1'b0,
      per_bank: 1'b1,
      postpone_limit: 6'd32,
      pullin_limit: 4'd8,
      fallback_cycles: 16'd4096,
      paydown_threshold: 6'd4,
      temp_enable: 1'b0,
      temp_interval: 24'd480000,
      temp_mr_addr: 8'd4,
      temp_mask: 8'h07,
      temp_shift: 3'd0,
      derate: '0,
      cal_enable: 1'b0,
      cal_interval: 24'd480000,
      cal_seq_entry: 6'd0
  };

  localparam power_cfg_t POWER_RESET = '{
      pd_enable: 1'b0,
      pd_idle: 16'd64,
      sr_enable: 1'b0,
      sr_idle: 20'd16384
  };

  localparam phy_cfg_t PHY_RESET = '{upd_window: 12'd512, lock_timeout: 16'd4096};

  localparam ecc_cfg_t ECC_RESET = '{
      fill_lines: FILL_LINES_W'(4),
      init_rows: INIT_ROWS_W'(1 << ROW_W),
      inject: '0
  };

  localparam logic [WORD_W-1:0] SEQ_RESET = {OP_END, CMD_NOP, 24'd0};

  localparam logic [WORD_W-1:0] BUILD_WORD = {
    8'(WRQ_DEPTH), 8'(RDQ_DEPTH), 8'(NUM_PORTS), 8'(NUM_CHANNELS)
  };

  // register state
  timing_set_t [NUM_POINTS-1:0] tset_d, tset_q;
  map_cfg_t map_d, map_q;
  port_cfg_t [MAX_PORTS-1:0] port_d, port_q;
  sched_cfg_t sched_d, sched_q;
  refresh_cfg_t refresh_d, refresh_q;
  power_cfg_t power_d, power_q;
  phy_cfg_t phy_d, phy_q;
  seq_entries_t entry_d, entry_q;
  ecc_cfg_t ecc_d, ecc_q;
  ecc_cfg_t ecc_live;
  ecc_log_t [NUM_CHANNELS-1:0] log_q;
  logic [NUM_CHANNELS-1:0] log_valid_q;
  logic [NUM_CHANNELS-1:0] log_overflow_q;
  logic [NUM_CHANNELS-1:0] log_open;
  logic [SEQ_DEPTH-1:0][WORD_W-1:0] seq_d, seq_q;
  logic [POINT_W-1:0] point_d, point_q;
  logic [NUM_IRQS-1:0] irq_enable_d, irq_enable_q;
  logic [NUM_IRQS-1:0] irq_status_d, irq_status_q;
  logic                switch_busy_q;
  logic                switch_ignored_q;
  logic [NUM_IRQS-1:0] irq_set;
  logic [NUM_IRQS-1:0] irq_seen;

  // a flag set in the cycle of a read's setup phase is read already
  assign irq_seen = irq_status_q | irq_set;

  // address decode
  logic    [     BLK_W-1:0] block;
  logic    [WORD_IDX_W-1:0] word;
  decode_t                  decode;
  logic                     read_only;

  assign block = paddr_i[APB_ADDR_W-1:6];
  assign word  = paddr_i[5:2];

  always_comb begin
    decode       = '0;
    read_only    = 1'b0;
    decode.block = RB_NONE;
    decode.word  = word;
    decode.point = paddr_i[7:6];
    decode.index = paddr_i[7:2];

    if (block == BLK_CTRL) begin
      if (word inside {W_CTRL, W_STATUS, W_IRQ_ENABLE, W_IRQ_STATUS}) begin
        decode.block = RB_CTRL;
      end else if (word == W_BUILD) begin
        decode.block = RB_CTRL;
        read_only    = 1'b1;
      end else if ((word >= W_CHAN_STATUS) && (32'(word - W_CHAN_STATUS) < NUM_CHANNELS)) begin
        decode.block = RB_CTRL;
        read_only    = 1'b1;
      end
    end else if ((block >> 2) == (BLK_TSET >> 2)) begin
      if (32'(word) < TSET_WORDS) begin
        decode.block = RB_TSET;
      end
    end else if (block == BLK_MAP) begin
      if (32'(word) < MAP_WORDS) begin
        decode.block      = RB_MAP;
        decode.static_reg = 1'b1;
      end
    end else if (block == BLK_PORT) begin
      if (32'(word) < NUM_PORTS) begin
        decode.block      = RB_PORT;
        decode.static_reg = 1'b1;
      end
    end else if (block == BLK_SCHED) begin
      if (32'(word) < SCHED_WORDS) begin
        decode.block = RB_SCHED;
      end
    end else if (block == BLK_REFRESH) begin
      if (32'(word) < REFRESH_WORDS) begin
        decode.block = RB_REFRESH;
      end
    end else if (block == BLK_POWER) begin
      if (32'(word) < POWER_WORDS) begin
        decode.block = RB_POWER;
      end else if ((32'(word) >= PHY_WORD0) && (32'(word) < PHY_WORD0 + PHY_WORDS)) begin
        decode.block = RB_PHY;
      end
    end else if (block == BLK_SEQ_ENTRY) begin
      if (32'(word) < SEQ_ENTRY_WORDS) begin
        decode.block = RB_SEQ_ENTRY;
      end
    end else if (block == BLK_ECC) begin
      if (32'(word) < ECC_REG_WORDS) begin
        decode.block      = RB_ECC;
        decode.static_reg = 32'(word) < ECC_STATIC_WORDS;
      end else if ((32'(word) >= ECC_LOG_WORD0) &&
                   (32'(word) < ECC_LOG_WORD0 + 2 * NUM_CHANNELS)) begin
        decode.block = RB_ECC_LOG;
        read_only    = !word[0];
      end
    end else if ((block >> 1) == (BLK_ECC_CNT >> 1)) begin
      if ((32'(paddr_i[6:5]) < NUM_CHANNELS) && (32'(paddr_i[4:2]) < ECC_CNT_WORDS)) begin
        decode.block = RB_ECC_CNT;
        read_only    = 1'b1;
      end
    end else if ((block >> 2) == (BLK_SEQ >> 2)) begin
      decode.block = RB_SEQ;
    end else if ((block >> 4) == (BLK_CNT >> 4)) begin
      if ((32'(paddr_i[9:8]) < NUM_CHANNELS) && (32'(paddr_i[7:2]) < CNT_WORDS)) begin
        decode.block = RB_CNT;
        read_only    = 1'b1;
      end
    end
  end

  // read data, formed in the setup phase
  logic [WORD_W-1:0] read_word;

  always_comb begin
    logic [CHAN_SEL_W-1:0] chan;
    chan      = paddr_i[9:8];
    read_word = '0;
    unique case (decode.block)
      RB_CTRL: begin
        unique case (word)
          W_CTRL: read_word = {22'd0, point_q, 8'd0};
          W_STATUS: begin
            read_word = {
              26'd0, cur_point_i, 1'b0, irq_seen[IRQ_IGNORED], switch_busy_i, cfg_state_i
            };
          end
          W_IRQ_ENABLE: read_word = WORD_W'(irq_enable_q);
          W_IRQ_STATUS: read_word = WORD_W'(irq_seen);
          W_BUILD: read_word = BUILD_WORD;
          default: begin
            for (int c = 0; c < NUM_CHANNELS; c++) begin
              if (word[1:0] == c[1:0]) begin
                read_word = chan_status_get(status_i[c]);
              end
            end
          end
        endcase
      end
      RB_TSET: read_word = tset_get(tset_q[decode.point], word);
      RB_MAP: read_word = map_get(map_q, word);
      RB_PORT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (word == p[WORD_IDX_W-1:0]) begin
            read_word = port_get(port_q[p]);
          end
        end
      end
      RB_SCHED: read_word = sched_get(sched_q, word);
      RB_REFRESH: read_word = refresh_get(refresh_q, word);
      RB_POWER, RB_PHY: read_word = power_get(power_q, phy_q, word);
      RB_SEQ_ENTRY: read_word = entry_get(entry_q, word);
      RB_SEQ: read_word = seq_q[decode.index];
      RB_ECC: read_word = ecc_get(map_q, ecc_q, word);
      RB_ECC_LOG: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (word[2:1] == c[1:0]) begin
            read_word = ecc_log_get(log_q[c], log_valid_q[c], log_overflow_q[c], word[0]);
          end
        end
      end
      RB_ECC_CNT: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (paddr_i[6:5] == c[1:0]) begin
            read_word = ecc_counter_get(ecc_counters_i[c], paddr_i[4:2]);
          end
        end
      end
      RB_CNT: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (chan == c[CHAN_SEL_W-1:0]) begin
            read_word = counter_get(counters_i[c], paddr_i[7:2]);
          end
        end
      end
      default: read_word = '0;
    endcase
  end

  // apb phases
  logic setup;
  logic access;
  logic capture;
  logic formed_q;
  logic complete;
  logic locked;
  logic write_en;
  decode_t decode_q;
  logic [WORD_W-1:0] rdata_q;
  logic error_q;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // an access phase whose setup phase fell in reset waits one cycle, in which the response
  // is formed from the access-phase address as a setup phase would have formed it
  assign capture = setup || (access && !formed_q);
  assign complete = access && formed_q;

  // the lock is taken in the access phase, so a write never lands after the state ends
  assign locked = pwrite_i && decode_q.static_reg && !cfg_state_i;
  assign write_en = complete && pwrite_i && !error_q && !locked;

  assign pready_o = complete;
  assign pslverr_o = complete && (error_q || locked);
  assign prdata_o = rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formed_q <= 1'b0;
    end else begin
      formed_q <= capture;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
      rdata_q  <= '0;
      error_q  <= 1'b0;
    end else if (capture) begin
      decode_q <= decode;
      rdata_q  <= read_word;
      error_q  <= (decode.block == RB_NONE) || (pwrite_i && read_only);
    end
  end

  // register writes, merged with the word read in the setup phase of the same transfer
  logic [  WORD_W-1:0] written;
  logic [NUM_IRQS-1:0] irq_clear;
  logic [CTRL_CLEAR:0] pulses_d;
  logic [CTRL_CLEAR:0] pulses_q;

  assign written              = merge(rdata_q, pwdata_i, pstrb_i);

  assign irq_set[IRQ_DONE]    = switch_busy_q && !switch_busy_i;
  assign irq_set[IRQ_IGNORED] = switch_ignored_i && !switch_ignored_q;
  assign irq_set[IRQ_ECC]     = |ecc_uncorrectable_i;

  // first-error logs
  // A write of 1 to VALID opens the log, and an error in the same cycle is taken
  // as the first error after it.

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      log_open[c] = write_en && (decode_q.block == RB_ECC_LOG) && decode_q.word[0] &&
          (decode_q.word[2:1] == c[1:0]) && pwdata_i[0] && pstrb_i[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q          <= '0;
      log_valid_q    <= '0;
      log_overflow_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ecc_log_i[c] && (!log_valid_q[c] || log_open[c])) begin
          log_q[c]          <= ecc_log_entry_i[c];
          log_valid_q[c]    <= 1'b1;
          log_overflow_q[c] <= 1'b0;
        end else if (log_open[c]) begin
          log_valid_q[c]    <= 1'b0;
          log_overflow_q[c] <= 1'b0;
        end else if (ecc_log_i[c]) begin
          log_overflow_q[c] <= 1'b1;
        end
      end
    end
  end

  // a used injection disarms, and a write in the same cycle merges with the disarmed word
  always_comb begin
    ecc_live = ecc_q;
    if (|ecc_inject_done_i) begin
      ecc_live.inject.arm = 1'b0;
    end
  end

  always_comb begin
    logic [WORD_W-1:0] write_bits;

    tset_d       = tset_q;
    map_d        = map_q;
    port_d       = port_q;
    sched_d      = sched_q;
    refresh_d    = refresh_q;
    power_d      = power_q;
    phy_d        = phy_q;
    entry_d      = entry_q;
    ecc_d        = ecc_live;
    seq_d        = seq_q;
    point_d      = point_q;
    irq_enable_d = irq_enable_q;
    irq_clear    = '0;
    pulses_d     = '0;
    write_bits   = merge('0, pwdata_i, pstrb_i);

    if (write_en) begin
      unique case (decode_q.block)
        RB_CTRL: begin
          unique case (decode_q.word)
            W_CTRL: begin
              pulses_d = write_bits[CTRL_CLEAR:0];
              point_d  = pstrb_i[CTRL_POINT/8] ? pwdata_i[CTRL_POINT+:POINT_W] : point_q;
            end
            W_STATUS: irq_clear[IRQ_IGNORED] = write_bits[STATUS_IGNORED];
            W_IRQ_ENABLE: irq_enable_d = pstrb_i[0] ? pwdata_i[NUM_IRQS-1:0] : irq_enable_q;
            W_IRQ_STATUS: irq_clear = write_bits[NUM_IRQS-1:0];
            default: ;
          endcase
        end
        RB_TSET: tset_d[decode_q.point] = tset_put(tset_q[decode_q.point], decode_q.word, written);
        RB_MAP: map_d = map_put(map_q, decode_q.word, written);
        RB_PORT: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (decode_q.word == p[WORD_IDX_W-1:0]) begin
              port_d[p] = port_put(written);
            end
          end
        end
        RB_SCHED: sched_d = sched_put(sched_q, decode_q.word, written);
        RB_REFRESH: refresh_d = refresh_put(refresh_q, decode_q.word, written);
        RB_POWER: power_d = power_put(power_q, decode_q.word, written);
        RB_PHY: phy_d = phy_put(phy_q, decode_q.word, written);
        RB_SEQ_ENTRY: entry_d = entry_put(entry_q, decode_q.word, written);
        RB_SEQ: seq_d[decode_q.index] = written;
        RB_ECC: begin
          if (decode_q.word == W_ECC_CTRL) begin
            map_d = ecc_map_put(map_q, written);
          end else if (decode_q.word == W_ECC_INJECT) begin
            ecc_d = ecc_put(
              ecc_live,
              decode_q.word,
              merge(
                ecc_get(map_q, ecc_live, decode_q.word), pwdata_i, pstrb_i)
            );
          end else begin
            ecc_d = ecc_put(ecc_live, decode_q.word, written);
          end
        end
        default: ;
      endcase
    end

    // a new event wins over a clear in the same cycle
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_POINTS; p++) begin
        tset_q[p] <= TSET_RESET;
      end
      map_q <= MAP_RESET;
      for (int p = 0; p < MAX_PORTS; p++) begin
        port_q[p] <= PORT_RESET;
      end
      sched_q   <= SCHED_RESET;
      refresh_q <= REFRESH_RESET;
      power_q   <= POWER_RESET;
      phy_q     <= PHY_RESET;
      entry_q   <= '0;
      ecc_q     <= ECC_RESET;
      for (int i = 0; i < SEQ_DEPTH; i++) begin
        seq_q[i] <= SEQ_RESET;
      end
      point_q          <= '0;
      irq_enable_q     <= '0;
      irq_status_q     <= '0;
      switch_busy_q    <= 1'b0;
      switch_ignored_q <= 1'b0;
      pulses_q         <= '0;
    end else begin
      tset_q           <= tset_d;
      map_q            <= map_d;
      port_q           <= port_d;
      sched_q          <= sched_d;
      refresh_q        <= refresh_d;
      power_q          <= power_d;
      phy_q            <= phy_d;
      entry_q          <= entry_d;
      ecc_q            <= ecc_d;
      seq_q            <= seq_d;
      point_q          <= point_d;
      irq_enable_q     <= irq_enable_d;
      irq_status_q     <= irq_status_d;
      switch_busy_q    <= switch_busy_i;
      switch_ignored_q <= switch_ignored_i;
      pulses_q         <= pulses_d;
    end
  end

  // outputs
  assign cfg_o.tset      = tset_q;
  assign cfg_o.map       = map_q;
  assign cfg_o.sched     = sched_q;
  assign cfg_o.refresh   = refresh_q;
  assign cfg_o.power     = power_q;
  assign cfg_o.phy       = phy_q;
  assign cfg_o.port      = port_q;
  assign cfg_o.seq_entry = entry_q;
  assign cfg_o.ecc       = ecc_q;
  assign seq_table_o     = seq_q;

  assign init_req_o      = pulses_q[CTRL_INIT];
  assign switch_req_o    = pulses_q[CTRL_SWITCH];
  assign drain_req_o     = pulses_q[CTRL_DRAIN];
  assign snapshot_o      = pulses_q[CTRL_SNAPSHOT];
  assign counter_clear_o = pulses_q[CTRL_CLEAR];
  assign switch_point_o  = point_q;

  assign irq_o           = |(irq_status_q & irq_enable_q);

  // apb protocol
  `YDM_ASSERT(a_enable_after_select, (psel_i && penable_i) |-> $past(psel_i))
  `YDM_ASSERT(a_setup_then_access, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `YDM_ASSERT(a_wait_held, (access && !pready_o) |=> (psel_i && penable_i))
  `YDM_ASSERT(a_enable_drops, (access && pready_o) |=> !penable_i)
  `YDM_ASSERT(a_enable_needs_select, penable_i |-> psel_i)
  `YDM_ASSERT(a_access_stable, (psel_i && penable_i) |-> ($stable(paddr_i) && $stable(pwrite_i)
                               && $stable(pwdata_i) && $stable(pstrb_i)))
  `YDM_ASSERT(a_ready_in_access, pready_o |-> (psel_i && penable_i))
  `YDM_ASSERT(a_error_in_access, pslverr_o |-> pready_o)
  `YDM_ASSERT_KNOWN(a_apb_known, {psel_i, penable_i})

  // one wait state at most, and none after a setup phase seen out of reset
  `YDM_ASSERT(a_ready_after_setup, (psel_i && !penable_i) |=> pready_o)
  `YDM_ASSERT(a_single_wait, (access && !pready_o) |=> pready_o)

  // control pulses last one cycle
  `YDM_ASSERT(a_pulses_single, (|pulses_q) |=> !(|pulses_q))
  `YDM_ASSERT(a_no_write_on_error, pslverr_o |-> !write_en)

endmodule
