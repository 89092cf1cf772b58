package ydm_regs_pkg;
  import ydm_pkg::*;

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned WORD_IDX_W = 4;
  localparam int unsigned CNT_IDX_W = 6;

  // byte lanes of a write
  function automatic logic [WORD_W-1:0] merge(logic [WORD_W-1:0] old, logic [WORD_W-1:0] data,
                                              logic [STRB_W-1:0] strb);
    logic [WORD_W-1:0] result;
    result = old;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) begin
        result[8*b+:8] = data[8*b+:8];
      end
    end
    return result;
  endfunction

  // reserved bits of a written word are dropped by the put functions
  /* verilator lint_off UNUSEDSIGNAL */

  // timing set words
  function automatic logic [WORD_W-1:0] tset_get(timing_set_t t, logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: result = {t.t_ras, t.t_rpab, t.t_rp, t.t_rcd};
      4'd1: result = {t.t_ccd_s, t.t_faw, t.t_rrd, t.t_rc};
      4'd2: result = {t.t_rtw, t.t_wtr_l, t.t_wtr_s, t.t_ccd_l};
      4'd3: result = {t.t_rfcpb, t.t_ppd, t.t_rtp, t.t_wr};
      4'd4: result = {t.t_mrw, t.t_pbr2pbr, t.t_pbr2act, t.t_rfcab};
      4'd5: result = {t.t_cke, t.t_xp, t.t_mrd, t.t_mrr};
      4'd6: result = {6'd0, t.ratio, t.t_sr, 6'd0, t.t_xsr};
      4'd7: result = {2'd0, t.wl, 2'd0, t.rl, t.t_refi};
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic timing_set_t tset_put(timing_set_t t, logic [WORD_IDX_W-1:0] word,
                                           logic [WORD_W-1:0] d);
    timing_set_t r;
    r = t;
    unique case (word)
      4'd0:    {r.t_ras, r.t_rpab, r.t_rp, r.t_rcd} = d;
      4'd1:    {r.t_ccd_s, r.t_faw, r.t_rrd, r.t_rc} = d;
      4'd2:    {r.t_rtw, r.t_wtr_l, r.t_wtr_s, r.t_ccd_l} = d;
      4'd3:    {r.t_rfcpb, r.t_ppd, r.t_rtp, r.t_wr} = d;
      4'd4:    {r.t_mrw, r.t_pbr2pbr, r.t_pbr2act, r.t_rfcab} = d;
      4'd5:    {r.t_cke, r.t_xp, r.t_mrd, r.t_mrr} = d;
      4'd6: begin
        r.t_xsr = d[9:0];
        r.t_sr  = d[23:16];
        r.ratio = ratio_e'(d[25:24]);
      end
      4'd7: begin
        r.t_refi = d[15:0];
        r.rl     = d[21:16];
        r.wl     = d[29:24];
      end
      default: ;
    endcase
    return r;
  endfunction

  // address map words
  function automatic logic [WORD_W-1:0] map_get(map_cfg_t m, logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: result = {18'd0, m.chan_pos[1], 2'd0, m.chan_pos[0]};
      4'd1: result = {2'd0, m.ba_pos[1], 2'd0, m.ba_pos[0], 2'd0, m.bg_pos[1], 2'd0, m.bg_pos[0]};
      4'd2: result = {18'd0, m.row_pos, 2'd0, m.col_pos};
      4'd3: begin
        result = {2'd0, m.xor_pos[3], 2'd0, m.xor_pos[2], 2'd0, m.xor_pos[1], 2'd0, m.xor_pos[0]};
      end
      4'd4: result = {28'd0, m.xor_en};
      4'd5: result = {11'd0, m.mem_size_mb};
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic map_cfg_t map_put(map_cfg_t m, logic [WORD_IDX_W-1:0] word,
                                       logic [WORD_W-1:0] d);
    map_cfg_t r;
    r = m;
    unique case (word)
      4'd0: begin
        r.chan_pos[0] = d[5:0];
        r.chan_pos[1] = d[13:8];
      end
      4'd1: begin
        r.bg_pos[0] = d[5:0];
        r.bg_pos[1] = d[13:8];
        r.ba_pos[0] = d[21:16];
        r.ba_pos[1] = d[29:24];
      end
      4'd2: begin
        r.col_pos = d[5:0];
        r.row_pos = d[13:8];
      end
      4'd3: begin
        r.xor_pos[0] = d[5:0];
        r.xor_pos[1] = d[13:8];
        r.xor_pos[2] = d[21:16];
        r.xor_pos[3] = d[29:24];
      end
      4'd4: r.xor_en = d[3:0];
      4'd5: r.mem_size_mb = d[20:0];
      default: ;
    endcase
    return r;
  endfunction

  // port words
  function automatic logic [WORD_W-1:0] port_get(port_cfg_t p);
    return {15'd0, p.interleave_dis, p.age_limit, 1'b0, p.rb_quota};
  endfunction

  function automatic port_cfg_t port_put(logic [WORD_W-1:0] d);
    port_cfg_t r;
    r.rb_quota       = d[6:0];
    r.age_limit      = d[15:8];
    r.interleave_dis = d[16];
    return r;
  endfunction

  // scheduler words
  function automatic logic [WORD_W-1:0] sched_get(sched_cfg_t s, logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: result = {10'd0, s.min_batch, 1'b0, s.wr_low_wm, 1'b0, s.wr_high_wm};
      4'd1: result = {20'd0, s.age_cap};
      4'd2: begin
        result = {
          s.page_timeout_max,
          s.page_timeout_min,
          s.page_timeout,
          3'd0,
          s.fast_act_en,
          2'd0,
          s.page_policy
        };
      end
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic sched_cfg_t sched_put(sched_cfg_t s, logic [WORD_IDX_W-1:0] word,
                                           logic [WORD_W-1:0] d);
    sched_cfg_t r;
    r = s;
    unique case (word)
      4'd0: begin
        r.wr_high_wm = d[6:0];
        r.wr_low_wm  = d[14:8];
        r.min_batch  = d[21:16];
      end
      4'd1:    r.age_cap = d[11:0];
      4'd2: begin
        r.page_policy      = page_policy_e'(d[1:0]);
        r.fast_act_en      = d[4];
        r.page_timeout     = d[15:8];
        r.page_timeout_min = d[23:16];
        r.page_timeout_max = d[31:24];
      end
      default: ;
    endcase
    return r;
  endfunction

  // refresh words
  function automatic logic [WORD_W-1:0] refresh_get(refresh_cfg_t f, logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: begin
        result = {
          2'd0,
          f.paydown_threshold,
          4'd0,
          f.pullin_limit,
          2'd0,
          f.postpone_limit,
          4'd0,
          f.cal_enable,
          f.temp_enable,
          f.per_bank,
          f.enable
        };
      end
      4'd1: result = {16'd0, f.fallback_cycles};
      4'd2: result = {8'd0, f.temp_interval};
      4'd3: result = {13'd0, f.temp_shift, f.temp_mask, f.temp_mr_addr};
      4'd4: result = {8'd0, f.derate};
      4'd5: result = {2'd0, f.cal_seq_entry, f.cal_interval};
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic refresh_cfg_t refresh_put(refresh_cfg_t f, logic [WORD_IDX_W-1:0] word,
                                               logic [WORD_W-1:0] d);
    refresh_cfg_t r;
    r = f;
    unique case (word)
      4'd0: begin
        r.enable            = d[0];
        r.per_bank          = d[1];
        r.temp_enable       = d[2];
        r.cal_enable        = d[3];
        r.postpone_limit    = d[13:8];
        r.pullin_limit      = d[19:16];
        r.paydown_threshold = d[29:24];
      end
      4'd1: r.fallback_cycles = d[15:0];
      4'd2: r.temp_interval = d[23:0];
      4'd3: begin
        r.temp_mr_addr = d[7:0];
        r.temp_mask    = d[15:8];
        r.temp_shift   = d[18:16];
      end
      4'd4: r.derate = d[23:0];
      4'd5: begin
        r.cal_interval  = d[23:0];
        r.cal_seq_entry = d[29:24];
      end
      default: ;
    endcase
    return r;
  endfunction

  // power and phy words share one block
  function automatic logic [WORD_W-1:0] power_get(power_cfg_t p, phy_cfg_t y,
                                                  logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: result = {30'd0, p.sr_enable, p.pd_enable};
      4'd1: result = {16'd0, p.pd_idle};
      4'd2: result = {12'd0, p.sr_idle};
      4'd4: result = {20'd0, y.upd_window};
      4'd5: result = {16'd0, y.lock_timeout};
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic power_cfg_t power_put(power_cfg_t p, logic [WORD_IDX_W-1:0] word,
                                           logic [WORD_W-1:0] d);
    power_cfg_t r;
    r = p;
    unique case (word)
      4'd0: begin
        r.pd_enable = d[0];
        r.sr_enable = d[1];
      end
      4'd1: r.pd_idle = d[15:0];
      4'd2: r.sr_idle = d[19:0];
      default: ;
    endcase
    return r;
  endfunction

  function automatic phy_cfg_t phy_put(phy_cfg_t y, logic [WORD_IDX_W-1:0] word,
                                       logic [WORD_W-1:0] d);
    phy_cfg_t r;
    r = y;
    unique case (word)
      4'd4: r.upd_window = d[11:0];
      4'd5: r.lock_timeout = d[15:0];
      default: ;
    endcase
    return r;
  endfunction

  // sequence entry point words
  typedef logic [NUM_SEQ_ENTRIES-1:0][SEQ_IDX_W-1:0] seq_entries_t;

  function automatic logic [WORD_W-1:0] entry_get(seq_entries_t e, logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: result = {2'd0, e[SEQ_PDX], 2'd0, e[SEQ_PDE], 2'd0, e[SEQ_SWITCH], 2'd0, e[SEQ_INIT]};
      4'd1: result = {18'd0, e[SEQ_SRX], 2'd0, e[SEQ_SRE]};
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic seq_entries_t entry_put(seq_entries_t e, logic [WORD_IDX_W-1:0] word,
                                             logic [WORD_W-1:0] d);
    seq_entries_t r;
    r = e;
    unique case (word)
      4'd0: begin
        r[SEQ_INIT]   = d[5:0];
        r[SEQ_SWITCH] = d[13:8];
        r[SEQ_PDE]    = d[21:16];
        r[SEQ_PDX]    = d[29:24];
      end
      4'd1: begin
        r[SEQ_SRE] = d[5:0];
        r[SEQ_SRX] = d[13:8];
      end
      default: ;
    endcase
    return r;
  endfunction

  // inline ecc words, ECC_CTRL is held in the map
  function automatic logic [WORD_W-1:0] ecc_get(map_cfg_t m, ecc_cfg_t e,
                                                logic [WORD_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      4'd0: result = {18'd0, m.colhi_pos, 7'd0, m.ecc_en};
      4'd1: result = {28'd0, e.fill_lines};
      4'd2: result = {13'd0, e.init_rows};
      4'd3: begin
        result = {
          17'd0,
          e.inject.bit_b,
          1'b0,
          e.inject.bit_a,
          2'd0,
          e.inject.channel,
          2'd0,
          e.inject.two_bits,
          e.inject.arm
        };
      end
      default: result = '0;
    endcase
    return result;
  endfunction

  // first-error log, the address word and the info word
  function automatic logic [WORD_W-1:0] ecc_log_get(ecc_log_t l, logic valid, logic overflow,
                                                    logic info);
    logic [WORD_W-1:0] result;
    if (info) begin
      result = {16'd0, l.syndrome, 1'b0, l.word, l.fill, l.uncorrectable, overflow, valid};
    end else begin
      result = {4'd0, l.addr.row[17:0], l.addr.bg, l.addr.ba, l.addr.col};
    end
    return result;
  endfunction

  function automatic logic [WORD_W-1:0] ecc_counter_get(ecc_counters_t e, logic [2:0] word);
    logic [WORD_W-1:0] result;
    unique case (word)
      3'd0: result = e.corrected;
      3'd1: result = e.uncorrectable;
      3'd2: result = e.check_rds;
      3'd3: result = e.cache_hits;
      3'd4: result = e.check_wrs;
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic map_cfg_t ecc_map_put(map_cfg_t m, logic [WORD_W-1:0] d);
    map_cfg_t r;
    r           = m;
    r.ecc_en    = d[0];
    r.colhi_pos = d[13:8];
    return r;
  endfunction

  function automatic ecc_cfg_t ecc_put(ecc_cfg_t e, logic [WORD_IDX_W-1:0] word,
                                       logic [WORD_W-1:0] d);
    ecc_cfg_t r;
    r = e;
    unique case (word)
      4'd1:    r.fill_lines = d[3:0];
      4'd2:    r.init_rows = d[18:0];
      4'd3: begin
        r.inject.arm      = d[0];
        r.inject.two_bits = d[1];
        r.inject.channel  = d[5:4];
        r.inject.bit_a    = d[10:8];
        r.inject.bit_b    = d[14:12];
      end
      default: ;
    endcase
    return r;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // read-only words
  function automatic logic [WORD_W-1:0] chan_status_get(chan_status_t s);
    return {
      22'd0, s.ref_limit_low, s.wrq_empty, s.rdq_empty, s.switch_ignored, s.point, s.power, s.seq_busy, s.init_done
    };
  endfunction

  function automatic logic [WORD_W-1:0] counter_get(chan_counters_t c, logic [CNT_IDX_W-1:0] word);
    logic [WORD_W-1:0] result;

    unique case (word)
      6'd0: result = c.cycles;
      6'd1: result = c.busy;
      6'd2: result = c.row_hits;
      6'd3: result = c.row_misses;
      6'd4: result = c.turnarounds;
      6'd5: result = c.rd_cas;
      6'd6: result = c.wr_cas;
      6'd7: result = c.acts;
      6'd8: result = c.refreshes;
      6'd9: result = c.updates;
      6'd10: result = c.rdq_occ_acc;
      6'd11: result = c.wrq_occ_acc;
      6'd12: result = {16'd0, c.wrq_occ_peak, c.rdq_occ_peak};
      6'd13: result = {16'd0, c.refresh_debt_peak, c.refresh_debt};
      default: result = '0;
    endcase
    return result;
  endfunction

endpackage
