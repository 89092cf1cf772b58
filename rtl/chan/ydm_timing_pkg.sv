package ydm_timing_pkg;

  import ydm_pkg::*;

  localparam int unsigned SPACE_W = 10;

  // one spacing in load form, the cycles after the command cycle and whether
  // it still blocks two cycles later
  typedef struct packed {
    logic [SPACE_W-1:0] value;
    logic               blocks;
  } spacing_t;

  typedef struct packed {
    spacing_t rcd;
    spacing_t ras;
    spacing_t rp;
    spacing_t rpab;
    spacing_t rc;
    spacing_t rtp;
    spacing_t wr_recovery;
    spacing_t rfcpb;
    spacing_t rfcab;
    spacing_t ccd_l;
    spacing_t ccd_s;
    spacing_t wtr_l;
    spacing_t wtr_s;
    spacing_t rtw;
    spacing_t rrd;
    spacing_t faw;
    spacing_t ppd;
    spacing_t pbr2act;
    spacing_t pbr2pbr;
    spacing_t mrw;
    spacing_t mrr;
    spacing_t mrd;
    spacing_t xp;
    spacing_t cke;
    spacing_t xsr;
    spacing_t sr;
    spacing_t rd_data;
    spacing_t wr_data;
  } spacing_set_t;

  function automatic spacing_t to_spacing(logic [SPACE_W-1:0] cycles);
    spacing_t result;
    result.value  = (cycles != '0) ? cycles - 1'b1 : '0;
    result.blocks = cycles > SPACE_W'(2);
    return result;
  endfunction

  function automatic logic [SPACE_W-1:0] max_cycles(logic [SPACE_W-1:0] a, logic [SPACE_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // write data ends WL plus the burst after the WR, and the write spacings count from there
  // the refresh interval is not a spacing
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic spacing_set_t derive_spacing(timing_set_t tset);
    /* verilator lint_on UNUSEDSIGNAL */
    spacing_set_t               result;
    logic         [SPACE_W-1:0] burst;
    logic         [SPACE_W-1:0] write_end;
    burst = SPACE_W'(burst_cycles(tset.ratio));
    write_end = SPACE_W'(tset.wl) + burst;
    result.rcd = to_spacing(SPACE_W'(tset.t_rcd));
    result.ras = to_spacing(SPACE_W'(tset.t_ras));
    result.rp = to_spacing(SPACE_W'(tset.t_rp));
    result.rpab = to_spacing(SPACE_W'(tset.t_rpab));
    result.rc = to_spacing(SPACE_W'(tset.t_rc));
    result.rtp = to_spacing(SPACE_W'(tset.t_rtp));
    result.wr_recovery = to_spacing(write_end + SPACE_W'(tset.t_wr));
    result.rfcpb = to_spacing(SPACE_W'(tset.t_rfcpb));
    result.rfcab = to_spacing(SPACE_W'(tset.t_rfcab));
    result.ccd_l = to_spacing(max_cycles(SPACE_W'(tset.t_ccd_l), burst));
    result.ccd_s = to_spacing(max_cycles(SPACE_W'(tset.t_ccd_s), burst));
    result.wtr_l = to_spacing(write_end + SPACE_W'(tset.t_wtr_l));
    result.wtr_s = to_spacing(write_end + SPACE_W'(tset.t_wtr_s));
    result.rtw = to_spacing(SPACE_W'(tset.t_rtw));
    result.rrd = to_spacing(SPACE_W'(tset.t_rrd));
    result.faw = to_spacing(SPACE_W'(tset.t_faw));
    result.ppd = to_spacing(SPACE_W'(tset.t_ppd));
    result.pbr2act = to_spacing(SPACE_W'(tset.t_pbr2act));
    result.pbr2pbr = to_spacing(SPACE_W'(tset.t_pbr2pbr));
    result.mrw = to_spacing(SPACE_W'(tset.t_mrw));
    result.mrr = to_spacing(SPACE_W'(tset.t_mrr));
    result.mrd = to_spacing(SPACE_W'(tset.t_mrd));
    result.xp = to_spacing(SPACE_W'(tset.t_xp));
    result.cke = to_spacing(SPACE_W'(tset.t_cke));
    result.xsr = to_spacing(tset.t_xsr);
    result.sr = to_spacing(SPACE_W'(tset.t_sr));
    result.rd_data = to_spacing(SPACE_W'(tset.rl) + burst);
    result.wr_data = to_spacing(write_end);
    return result;
  endfunction

endpackage
