module tic_regs
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int DATA_W = 12,
    parameter int DIFF_TAPS = 15
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic      [ APB_ADDR_W-1:0]             i_paddr,
    input  logic      [           31:0]             i_pwdata,
    input  logic      [            3:0]             i_pstrb,
    input  logic      [            2:0]             i_pprot,
    output logic      [           31:0]             o_prdata,
    output logic                                    o_pready,
    output logic                                    o_pslverr,
    output logic                                    o_irq,
    output mode_e                                   o_mode,
    output logic      [            2:0]             o_loop_en,
    output logic      [ WIN_LOG2_W-1:0]             o_win_log2,
    output logic                                    o_apply,
    output logic      [     NUM_CH-1:0][ OFF_W-1:0] o_fg_off,
    output logic      [     NUM_CH-1:0][GAIN_W-1:0] o_fg_gain,
    output logic      [     NUM_CH-1:0][SKEW_W-1:0] o_fg_skew,
    output loop_cfg_t                               o_loop_cfg,
    output qual_cfg_t                               o_qual_cfg,
    output est_cfg_t                                o_est_cfg,
    input  logic      [     NUM_CH-1:0][ OFF_W-1:0] i_act_off,
    input  logic      [     NUM_CH-1:0][GAIN_W-1:0] i_act_gain,
    input  logic      [     NUM_CH-1:0][SKEW_W-1:0] i_act_skew,
    input  logic      [           31:0]             i_epoch,
    input  logic                                    i_apply_pending,
    input  logic                                    i_result_pending,
    input  logic      [           31:0]             i_win_count,
    input  logic      [     NUM_CH-1:0][ ACC_W-1:0] i_snap_s1,
    input  logic      [     NUM_CH-1:0][ ACC_W-1:0] i_snap_alt,
    input  logic      [     NUM_CH-1:0][ ACC_W-1:0] i_snap_s2,
    input  logic      [     NUM_CH-1:0][ ACC_W-1:0] i_snap_x,
    input  logic      [ WORD_CNT_W-1:0]             i_snap_cnt,
    input  logic      [ WORD_CNT_W-1:0]             i_snap_gated,
    input  logic      [ WIN_LOG2_W-1:0]             i_snap_win_log2,
    input  logic                                    i_snap_sat,
    input  logic      [     NUM_CH-1:0]             i_ovr_ch,
    input  logic      [     NUM_CH-1:0]             i_sat_ch,
    input  logic                                    i_acc_sat,
    input  logic      [            2:0]             i_clamp_hit,
    input  logic                                    i_converged,
    input  logic                                    i_verdict_valid,
    input  logic                                    i_eligible,
    input  logic      [       WR_W-1:0]             i_win_reasons,
    input  logic      [       BR_W-1:0]             i_win_blk_reasons,
    input  logic                                    i_freeze,
    input  logic      [EST_EPOCH_W-1:0]             i_est_epoch,
    input  logic      [ EST_USED_W-1:0]             i_est_used,
    input  logic      [ EST_DROP_W-1:0]             i_est_drop,
    input  logic      [   NUM_CH/2-1:0]             i_est_held,
    input  logic                                    i_est_sat
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam int IDX_W = 4;
  localparam int SNAP_WORD_W = 3;
  localparam int SM_W = 6;
  localparam int SNAP_LSB = $clog2(SNAP_STRIDE);

  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_APPLY,
    SEL_WINDOW,
    SEL_STEP,
    SEL_CONV_OFF,
    SEL_CONV_GAIN,
    SEL_CONV_SKEW,
    SEL_CONV_WIN,
    SEL_POW_MIN,
    SEL_TONE_TH,
    SEL_RHO_DC_TH,
    SEL_RHO_NYQ_TH,
    SEL_GATE_MAX,
    SEL_MIN_FILL,
    SEL_FG_OFF,
    SEL_FG_GAIN,
    SEL_FG_SKEW,
    SEL_ACT_OFF,
    SEL_ACT_GAIN,
    SEL_ACT_SKEW,
    SEL_EPOCH,
    SEL_WIN_COUNT,
    SEL_SNAP,
    SEL_SNAP_CNT,
    SEL_SNAP_INFO,
    SEL_SNAP_GATED,
    SEL_STATUS,
    SEL_STICKY_OVR,
    SEL_STICKY_OSAT,
    SEL_STICKY_MISC,
    SEL_IRQ_EN,
    SEL_IRQ_STATUS,
    SEL_EST_CFG,
    SEL_EST_SCHED,
    SEL_EST_EPOCH,
    SEL_EST_USED,
    SEL_EST_DROP,
    SEL_EST_HELD
  } reg_sel_e;

  // snapshot record word order
  localparam logic [SNAP_WORD_W-1:0] SNAP_S1_LO = 3'd0;
  localparam logic [SNAP_WORD_W-1:0] SNAP_S1_HI = 3'd1;
  localparam logic [SNAP_WORD_W-1:0] SNAP_A_LO = 3'd2;
  localparam logic [SNAP_WORD_W-1:0] SNAP_A_HI = 3'd3;
  localparam logic [SNAP_WORD_W-1:0] SNAP_S2_LO = 3'd4;
  localparam logic [SNAP_WORD_W-1:0] SNAP_S2_HI = 3'd5;
  localparam logic [SNAP_WORD_W-1:0] SNAP_X_LO = 3'd6;
  localparam logic [SNAP_WORD_W-1:0] SNAP_X_HI = 3'd7;

  localparam logic [31:0] CONFIG_WORD = {
    3'b0, 5'(LATENCY), 3'b0, 5'(DIFF_TAPS), 3'b0, 5'(DATA_W), 3'b0, 5'(NUM_CH)
  };

  function automatic logic in_clamp(logic signed [31:0] value, int clamp);
    return value >= -clamp && value <= clamp;
  endfunction

  // register fields
  mode_e                                   mode_r;
  mode_e                                   mode_nxt;
  logic      [            2:0]             loop_en_r;
  logic      [            2:0]             loop_en_nxt;
  logic      [ WIN_LOG2_W-1:0]             win_log2_r;
  logic      [ WIN_LOG2_W-1:0]             win_log2_nxt;
  loop_cfg_t                               loop_cfg_r;
  loop_cfg_t                               loop_cfg_nxt;
  qual_cfg_t                               qual_cfg_r;
  qual_cfg_t                               qual_cfg_nxt;
  est_cfg_t                                est_cfg_r;
  est_cfg_t                                est_cfg_nxt;
  logic      [     NUM_CH-1:0][ OFF_W-1:0] fg_off_r;
  logic      [     NUM_CH-1:0][ OFF_W-1:0] fg_off_nxt;
  logic      [     NUM_CH-1:0][GAIN_W-1:0] fg_gain_r;
  logic      [     NUM_CH-1:0][GAIN_W-1:0] fg_gain_nxt;
  logic      [     NUM_CH-1:0][SKEW_W-1:0] fg_skew_r;
  logic      [     NUM_CH-1:0][SKEW_W-1:0] fg_skew_nxt;
  logic      [      IRQ_W-1:0]             irq_en_r;
  logic      [      IRQ_W-1:0]             irq_en_nxt;
  logic      [     NUM_CH-1:0]             sticky_ovr_r;
  logic      [     NUM_CH-1:0]             sticky_ovr_nxt;
  logic      [     NUM_CH-1:0]             sticky_osat_r;
  logic      [     NUM_CH-1:0]             sticky_osat_nxt;
  logic      [       SM_W-1:0]             sticky_misc_r;
  logic      [       SM_W-1:0]             sticky_misc_nxt;
  logic      [      IRQ_W-1:0]             irq_status_r;
  logic      [      IRQ_W-1:0]             irq_status_nxt;
  logic                                    irq_r;
  logic                                    converged_r;
  logic                                    verdict_seen_r;
  logic                                    eligible_r;
  logic      [       BR_W-1:0]             blk_reasons_r;
  logic      [       WR_W-1:0]             win_reasons_r;

  // apb state
  logic                                    xfer_r;
  logic                                    xfer_nxt;
  logic                                    rd_wait_r;
  logic                                    rd_err_r;
  logic      [           31:0]             rd_data_r;
  logic                                    setup;
  logic                                    access;
  logic                                    orphan;
  logic                                    rd_first;
  logic                                    rd_done;
  logic                                    wr_fire;
  logic                                    wr_err;
  logic                                    wr_en;

  // decode
  reg_sel_e                                sel;
  logic      [      IDX_W-1:0]             idx;
  logic      [       CH_W-1:0]             ch;
  logic                                    ch_ok;
  logic      [      IDX_W-1:0]             snap_idx;
  logic                                    snap_ok;
  logic      [       CH_W-1:0]             snap_ch;
  logic                                    aligned;
  logic      [ APB_ADDR_W-1:0]             array_base;
  logic      [ APB_ADDR_W-1:0]             snap_base;
  logic      [SNAP_WORD_W-1:0]             snap_word;
  logic                                    sel_ro;
  logic                                    sel_legal;

  // write data
  logic      [           31:0]             byte_mask;
  logic      [           31:0]             set_mask;
  logic      [           31:0]             old_word;
  logic      [           31:0]             new_word;
  logic      [           31:0]             rd_word;

  // packed register words
  logic      [           31:0]             ctrl_word;
  logic      [           31:0]             step_word;
  logic      [           31:0]             status_word;
  logic      [           31:0]             est_cfg_word;
  logic      [           31:0]             est_sched_word;
  logic      [      ACC_W-1:0]             snap_sum;

  // events
  logic      [      IRQ_W-1:0]             irq_set;
  logic      [       SM_W-1:0]             misc_set;

  // address decode
  assign idx = i_paddr[5:2];
  assign snap_word = i_paddr[SNAP_LSB-1:2];
  assign ch_ok = 32'(idx) < NUM_CH;
  assign ch = idx[CH_W-1:0];
  assign snap_idx = i_paddr[SNAP_LSB+IDX_W-1:SNAP_LSB];
  assign snap_ok = 32'(snap_idx) < NUM_CH;
  assign snap_ch = snap_idx[CH_W-1:0];
  assign aligned = i_paddr[1:0] == 2'b00;
  assign array_base = {i_paddr[APB_ADDR_W-1:IDX_W+2], {(IDX_W + 2) {1'b0}}};
  assign snap_base = {i_paddr[APB_ADDR_W-1:SNAP_LSB+IDX_W], {(SNAP_LSB + IDX_W) {1'b0}}};

  always_comb begin
    sel = SEL_NONE;
    unique case (i_paddr)
      REG_ID:          sel = SEL_ID;
      REG_VERSION:     sel = SEL_VERSION;
      REG_CONFIG:      sel = SEL_CONFIG;
      REG_CTRL:        sel = SEL_CTRL;
      REG_APPLY:       sel = SEL_APPLY;
      REG_WINDOW:      sel = SEL_WINDOW;
      REG_STEP:        sel = SEL_STEP;
      REG_CONV_OFF:    sel = SEL_CONV_OFF;
      REG_CONV_GAIN:   sel = SEL_CONV_GAIN;
      REG_CONV_SKEW:   sel = SEL_CONV_SKEW;
      REG_CONV_WIN:    sel = SEL_CONV_WIN;
      REG_POW_MIN:     sel = SEL_POW_MIN;
      REG_TONE_TH:     sel = SEL_TONE_TH;
      REG_RHO_DC_TH:   sel = SEL_RHO_DC_TH;
      REG_RHO_NYQ_TH:  sel = SEL_RHO_NYQ_TH;
      REG_GATE_MAX:    sel = SEL_GATE_MAX;
      REG_MIN_FILL:    sel = SEL_MIN_FILL;
      REG_EPOCH:       sel = SEL_EPOCH;
      REG_WIN_COUNT:   sel = SEL_WIN_COUNT;
      REG_SNAP_CNT:    sel = SEL_SNAP_CNT;
      REG_SNAP_INFO:   sel = SEL_SNAP_INFO;
      REG_SNAP_GATED:  sel = SEL_SNAP_GATED;
      REG_STATUS:      sel = SEL_STATUS;
      REG_STICKY_OVR:  sel = SEL_STICKY_OVR;
      REG_STICKY_OSAT: sel = SEL_STICKY_OSAT;
      REG_STICKY_MISC: sel = SEL_STICKY_MISC;
      REG_IRQ_EN:      sel = SEL_IRQ_EN;
      REG_IRQ_STATUS:  sel = SEL_IRQ_STATUS;
      REG_EST_CFG:     sel = SEL_EST_CFG;
      REG_EST_SCHED:   sel = SEL_EST_SCHED;
      REG_EST_EPOCH:   sel = SEL_EST_EPOCH;
      REG_EST_USED:    sel = SEL_EST_USED;
      REG_EST_DROP:    sel = SEL_EST_DROP;
      REG_EST_HELD:    sel = SEL_EST_HELD;
      default: begin
        if (aligned && ch_ok) begin
          if (array_base == REG_FG_OFF) sel = SEL_FG_OFF;
          if (array_base == REG_FG_GAIN) sel = SEL_FG_GAIN;
          if (array_base == REG_FG_SKEW) sel = SEL_FG_SKEW;
          if (array_base == REG_ACT_OFF) sel = SEL_ACT_OFF;
          if (array_base == REG_ACT_GAIN) sel = SEL_ACT_GAIN;
          if (array_base == REG_ACT_SKEW) sel = SEL_ACT_SKEW;
        end
        if (aligned && snap_ok && snap_base == REG_SNAP) sel = SEL_SNAP;
      end
    endcase
  end

  always_comb begin
    sel_ro = 1'b0;
    unique case (sel)
      SEL_ID, SEL_VERSION, SEL_CONFIG, SEL_ACT_OFF, SEL_ACT_GAIN, SEL_ACT_SKEW, SEL_EPOCH,
      SEL_WIN_COUNT, SEL_SNAP, SEL_SNAP_CNT, SEL_SNAP_INFO, SEL_SNAP_GATED, SEL_STATUS,
      SEL_EST_EPOCH, SEL_EST_USED, SEL_EST_DROP, SEL_EST_HELD:
      sel_ro = 1'b1;
      default: sel_ro = 1'b0;
    endcase
  end

  // packed words
  assign ctrl_word = {25'b0, loop_en_r, 2'b0, mode_r};
  assign step_word = {
    3'b0, loop_cfg_r.kl, 4'b0, loop_cfg_r.ks, 4'b0, loop_cfg_r.kg, 4'b0, loop_cfg_r.ko
  };
  assign est_cfg_word = {
    3'b0,
    est_cfg_r.hold_log2,
    3'b0,
    est_cfg_r.floor_log2,
    4'b0,
    est_cfg_r.est_cold_log2,
    4'b0,
    est_cfg_r.est_log2
  };
  assign est_sched_word = {
    4'b0,
    est_cfg_r.conv_epochs,
    4'b0,
    est_cfg_r.n_cold,
    6'b0,
    est_cfg_r.ks_cold,
    6'b0,
    est_cfg_r.kg_cold
  };
  assign status_word = {
    10'b0,
    win_reasons_r,
    1'b0,
    blk_reasons_r,
    1'b0,
    verdict_seen_r,
    eligible_r,
    i_result_pending,
    i_apply_pending,
    i_converged,
    mode_r
  };

  always_comb begin
    snap_sum = i_snap_s1[snap_ch];
    unique case (snap_word)
      SNAP_S1_LO, SNAP_S1_HI: snap_sum = i_snap_s1[snap_ch];
      SNAP_A_LO, SNAP_A_HI:   snap_sum = i_snap_alt[snap_ch];
      SNAP_S2_LO, SNAP_S2_HI: snap_sum = i_snap_s2[snap_ch];
      SNAP_X_LO, SNAP_X_HI:   snap_sum = i_snap_x[snap_ch];
      default:                snap_sum = i_snap_s1[snap_ch];
    endcase
  end

  // read and write muxes
  always_comb begin
    old_word = '0;
    unique case (sel)
      SEL_CTRL:       old_word = ctrl_word;
      SEL_WINDOW:     old_word = 32'(win_log2_r);
      SEL_STEP:       old_word = step_word;
      SEL_CONV_OFF:   old_word = 32'(loop_cfg_r.conv_off);
      SEL_CONV_GAIN:  old_word = 32'(loop_cfg_r.conv_gain);
      SEL_CONV_SKEW:  old_word = 32'(loop_cfg_r.conv_skew);
      SEL_CONV_WIN:   old_word = 32'(loop_cfg_r.conv_windows);
      SEL_POW_MIN:    old_word = 32'(qual_cfg_r.pow_min);
      SEL_TONE_TH:    old_word = 32'(qual_cfg_r.tone_th);
      SEL_RHO_DC_TH:  old_word = 32'(qual_cfg_r.rho_dc_th);
      SEL_RHO_NYQ_TH: old_word = 32'(qual_cfg_r.rho_nyq_th);
      SEL_GATE_MAX:   old_word = 32'(qual_cfg_r.gate_max);
      SEL_MIN_FILL:   old_word = 32'(qual_cfg_r.min_fill);
      SEL_FG_OFF:     old_word = 32'(fg_off_r[ch]);
      SEL_FG_GAIN:    old_word = 32'(fg_gain_r[ch]);
      SEL_FG_SKEW:    old_word = 32'(fg_skew_r[ch]);
      SEL_IRQ_EN:     old_word = 32'(irq_en_r);
      SEL_EST_CFG:    old_word = est_cfg_word;
      SEL_EST_SCHED:  old_word = est_sched_word;
      default:        old_word = '0;
    endcase
  end

  always_comb begin
    rd_word = old_word;
    unique case (sel)
      SEL_ID:          rd_word = BLOCK_ID;
      SEL_VERSION:     rd_word = BLOCK_VERSION;
      SEL_CONFIG:      rd_word = CONFIG_WORD;
      SEL_APPLY:       rd_word = 32'(i_apply_pending);
      SEL_ACT_OFF:     rd_word = 32'($signed(i_act_off[ch]));
      SEL_ACT_GAIN:    rd_word = 32'($signed(i_act_gain[ch]));
      SEL_ACT_SKEW:    rd_word = 32'($signed(i_act_skew[ch]));
      SEL_EPOCH:       rd_word = i_epoch;
      SEL_WIN_COUNT:   rd_word = i_win_count;
      SEL_SNAP:        rd_word = snap_word[0] ? 32'($signed(snap_sum[ACC_W-1:32])) : snap_sum[31:0];
      SEL_SNAP_CNT:    rd_word = 32'(i_snap_cnt);
      SEL_SNAP_INFO:   rd_word = {23'b0, i_snap_sat, 3'b0, i_snap_win_log2};
      SEL_SNAP_GATED:  rd_word = 32'(i_snap_gated);
      SEL_STATUS:      rd_word = status_word;
      SEL_STICKY_OVR:  rd_word = 32'(sticky_ovr_r);
      SEL_STICKY_OSAT: rd_word = 32'(sticky_osat_r);
      SEL_STICKY_MISC: rd_word = 32'(sticky_misc_r);
      SEL_IRQ_STATUS:  rd_word = 32'(irq_status_r);
      SEL_EST_EPOCH:   rd_word = 32'(i_est_epoch);
      SEL_EST_USED:    rd_word = 32'(i_est_used);
      SEL_EST_DROP:    rd_word = 32'(i_est_drop);
      SEL_EST_HELD:    rd_word = 32'(i_est_held);
      default:         rd_word = old_word;
    endcase
  end

  // byte merge and legality
  assign byte_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign new_word  = (old_word & ~byte_mask) | (i_pwdata & byte_mask);
  assign set_mask  = i_pwdata & byte_mask;

  always_comb begin
    sel_legal = 1'b1;
    unique case (sel)
      SEL_NONE: sel_legal = 1'b0;
      SEL_CTRL: sel_legal = new_word[1:0] != 2'd3;
      SEL_WINDOW:
      sel_legal = new_word[WIN_LOG2_W-1:0] >= WIN_LOG2_W'(WIN_LOG2_MIN)
          && new_word[WIN_LOG2_W-1:0] <= WIN_LOG2_W'(WIN_LOG2_MAX);
      SEL_CONV_WIN: sel_legal = new_word[7:0] != 8'd0;
      SEL_EST_SCHED: sel_legal = new_word[27:24] != 4'd0;
      SEL_FG_OFF: sel_legal = in_clamp(32'($signed(new_word[OFF_W-1:0])), OFF_CLAMP);
      SEL_FG_GAIN: sel_legal = in_clamp(32'($signed(new_word[GAIN_W-1:0])), GAIN_CLAMP);
      SEL_FG_SKEW: sel_legal = in_clamp(32'($signed(new_word[SKEW_W-1:0])), SKEW_CLAMP);
      default: sel_legal = 1'b1;
    endcase
  end

  // apb handshake
  assign setup = i_psel & ~i_penable;
  assign access = i_rst_n & i_psel & i_penable & xfer_r;
  assign rd_first = access & ~i_pwrite & ~rd_wait_r;
  assign rd_done = access & ~i_pwrite & rd_wait_r;
  assign wr_fire = access & i_pwrite;
  assign orphan = i_rst_n & i_psel & i_penable & ~xfer_r;
  assign wr_err = sel_ro | ~sel_legal;
  assign wr_en = wr_fire & ~wr_err;

  // an access phase without a setup phase of its own was cut by reset, and it is ended
  // at once with an error and no effect, because the master holds it until PREADY
  assign o_pready = wr_fire | rd_done | orphan;
  assign o_pslverr = (wr_fire & wr_err) | (rd_done & rd_err_r) | orphan;
  assign o_prdata = rd_done ? rd_data_r : '0;

  always_comb begin
    xfer_nxt = xfer_r;
    if (setup) begin
      xfer_nxt = 1'b1;
    end else if (!i_psel || o_pready) begin
      xfer_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xfer_r    <= 1'b0;
      rd_wait_r <= 1'b0;
      rd_err_r  <= 1'b0;
    end else begin
      xfer_r    <= xfer_nxt;
      rd_wait_r <= rd_first;
      rd_err_r  <= rd_first & (sel == SEL_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_first) begin
      rd_data_r <= rd_word;
    end
  end

  // writable fields
  always_comb begin
    mode_nxt     = mode_r;
    loop_en_nxt  = loop_en_r;
    win_log2_nxt = win_log2_r;
    loop_cfg_nxt = loop_cfg_r;
    qual_cfg_nxt = qual_cfg_r;
    est_cfg_nxt  = est_cfg_r;
    fg_off_nxt   = fg_off_r;
    fg_gain_nxt  = fg_gain_r;
    fg_skew_nxt  = fg_skew_r;
    irq_en_nxt   = irq_en_r;
    if (wr_en) begin
      unique case (sel)
        SEL_CTRL: begin
          mode_nxt    = mode_e'(new_word[1:0]);
          loop_en_nxt = new_word[6:4];
        end
        SEL_WINDOW:     win_log2_nxt = new_word[WIN_LOG2_W-1:0];
        SEL_STEP: begin
          loop_cfg_nxt.ko = new_word[3:0];
          loop_cfg_nxt.kg = new_word[11:8];
          loop_cfg_nxt.ks = new_word[19:16];
          loop_cfg_nxt.kl = new_word[28:24];
        end
        SEL_CONV_OFF:   loop_cfg_nxt.conv_off = new_word[15:0];
        SEL_CONV_GAIN:  loop_cfg_nxt.conv_gain = new_word[15:0];
        SEL_CONV_SKEW:  loop_cfg_nxt.conv_skew = new_word[15:0];
        SEL_CONV_WIN:   loop_cfg_nxt.conv_windows = new_word[7:0];
        SEL_POW_MIN:    qual_cfg_nxt.pow_min = new_word[23:0];
        SEL_TONE_TH:    qual_cfg_nxt.tone_th = new_word[15:0];
        SEL_RHO_DC_TH:  qual_cfg_nxt.rho_dc_th = new_word[15:0];
        SEL_RHO_NYQ_TH: qual_cfg_nxt.rho_nyq_th = new_word[15:0];
        SEL_GATE_MAX:   qual_cfg_nxt.gate_max = new_word[7:0];
        SEL_MIN_FILL:   qual_cfg_nxt.min_fill = new_word[7:0];
        SEL_FG_OFF:     fg_off_nxt[ch] = new_word[OFF_W-1:0];
        SEL_FG_GAIN:    fg_gain_nxt[ch] = new_word[GAIN_W-1:0];
        SEL_FG_SKEW:    fg_skew_nxt[ch] = new_word[SKEW_W-1:0];
        SEL_IRQ_EN:     irq_en_nxt = new_word[IRQ_W-1:0];
        SEL_EST_CFG: begin
          est_cfg_nxt.est_log2      = new_word[3:0];
          est_cfg_nxt.est_cold_log2 = new_word[11:8];
          est_cfg_nxt.floor_log2    = new_word[20:16];
          est_cfg_nxt.hold_log2     = new_word[28:24];
        end
        SEL_EST_SCHED: begin
          est_cfg_nxt.kg_cold     = new_word[1:0];
          est_cfg_nxt.ks_cold     = new_word[9:8];
          est_cfg_nxt.n_cold      = new_word[19:16];
          est_cfg_nxt.conv_epochs = new_word[27:24];
        end
        default:        ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_BYPASS;
      loop_en_r <= 3'b111;
      win_log2_r <= WIN_LOG2_W'(WIN_LOG2_RESET);
      loop_cfg_r <= '{
          ko: KO_RESET,
          kg: KG_RESET,
          ks: KS_RESET,
          kl: KL_RESET,
          conv_off: conv_off_reset(DATA_W),
          conv_gain: CONV_GAIN_RESET,
          conv_skew: CONV_SKEW_RESET,
          conv_windows: CONV_WINDOWS_RESET
      };
      qual_cfg_r <= '{
          pow_min: POW_MIN_RESET,
          tone_th: TONE_TH_RESET,
          rho_dc_th: RHO_DC_TH_RESET,
          rho_nyq_th: RHO_NYQ_TH_RESET,
          gate_max: GATE_MAX_RESET,
          min_fill: MIN_FILL_RESET
      };
      est_cfg_r <= '{
          est_log2: EST_LOG2_RESET,
          est_cold_log2: EST_COLD_LOG2_RESET,
          floor_log2: FLOOR_LOG2_RESET,
          hold_log2: HOLD_LOG2_RESET,
          kg_cold: KG_COLD_RESET,
          ks_cold: KS_COLD_RESET,
          n_cold: N_COLD_RESET,
          conv_epochs: CONV_EPOCHS_RESET
      };
      fg_off_r <= '0;
      fg_gain_r <= '0;
      fg_skew_r <= '0;
      irq_en_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      loop_en_r <= loop_en_nxt;
      win_log2_r <= win_log2_nxt;
      loop_cfg_r <= loop_cfg_nxt;
      qual_cfg_r <= qual_cfg_nxt;
      est_cfg_r <= est_cfg_nxt;
      fg_off_r <= fg_off_nxt;
      fg_gain_r <= fg_gain_nxt;
      fg_skew_r <= fg_skew_nxt;
      irq_en_r <= irq_en_nxt;
    end
  end

  // apply request, combinational so that it takes effect at the edge that completes the write
  assign o_apply = wr_en & (sel == SEL_APPLY) & set_mask[0];

  // sticky and interrupt events
  assign misc_set[SM_ACC_SAT] = i_acc_sat;
  assign misc_set[SM_CLAMP_OFF] = i_clamp_hit[EN_OFF];
  assign misc_set[SM_CLAMP_GAIN] = i_clamp_hit[EN_GAIN];
  assign misc_set[SM_CLAMP_SKEW] = i_clamp_hit[EN_SKEW];
  assign misc_set[SM_FREEZE] = i_freeze;
  assign misc_set[SM_EST_SAT] = i_est_sat;

  assign irq_set[IRQ_CONVERGED] = i_converged & ~converged_r;
  assign irq_set[IRQ_SATURATION] = (|i_ovr_ch) | (|i_sat_ch) | i_acc_sat | i_est_sat;
  assign irq_set[IRQ_FREEZE] = i_freeze;

  // a write-one-to-clear loses against an event on the same bit
  always_comb begin
    sticky_ovr_nxt  = sticky_ovr_r;
    sticky_osat_nxt = sticky_osat_r;
    sticky_misc_nxt = sticky_misc_r;
    irq_status_nxt  = irq_status_r;
    if (wr_en) begin
      unique case (sel)
        SEL_STICKY_OVR:  sticky_ovr_nxt = sticky_ovr_r & ~set_mask[NUM_CH-1:0];
        SEL_STICKY_OSAT: sticky_osat_nxt = sticky_osat_r & ~set_mask[NUM_CH-1:0];
        SEL_STICKY_MISC: sticky_misc_nxt = sticky_misc_r & ~set_mask[SM_W-1:0];
        SEL_IRQ_STATUS:  irq_status_nxt = irq_status_r & ~set_mask[IRQ_W-1:0];
        default:         ;
      endcase
    end
    sticky_ovr_nxt  = sticky_ovr_nxt | i_ovr_ch;
    sticky_osat_nxt = sticky_osat_nxt | i_sat_ch;
    sticky_misc_nxt = sticky_misc_nxt | misc_set;
    irq_status_nxt  = irq_status_nxt | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_ovr_r   <= '0;
      sticky_osat_r  <= '0;
      sticky_misc_r  <= '0;
      irq_status_r   <= '0;
      irq_r          <= 1'b0;
      converged_r    <= 1'b0;
      verdict_seen_r <= 1'b0;
      eligible_r     <= 1'b0;
      blk_reasons_r  <= '0;
      win_reasons_r  <= '0;
    end else begin
      sticky_ovr_r  <= sticky_ovr_nxt;
      sticky_osat_r <= sticky_osat_nxt;
      sticky_misc_r <= sticky_misc_nxt;
      irq_status_r  <= irq_status_nxt;
      irq_r         <= |(irq_status_nxt & irq_en_nxt);
      converged_r   <= i_converged;
      if (i_verdict_valid) begin
        verdict_seen_r <= 1'b1;
        eligible_r     <= i_eligible;
        blk_reasons_r  <= i_win_blk_reasons;
        win_reasons_r  <= i_win_reasons;
      end
    end
  end

  assign o_irq = irq_r & i_rst_n;

  // configuration outputs
  assign o_mode = mode_r;
  assign o_loop_en = loop_en_r;
  assign o_win_log2 = win_log2_r;
  assign o_loop_cfg = loop_cfg_r;
  assign o_qual_cfg = qual_cfg_r;
  assign o_est_cfg = est_cfg_r;
  assign o_fg_off = fg_off_r;
  assign o_fg_gain = fg_gain_r;
  assign o_fg_skew = fg_skew_r;

  // protection and the bits above each field are ignored
  logic unused;
  assign unused = ^{i_pprot, set_mask, new_word};

`ifndef SYNTHESIS
  localparam int CFG_W = $bits(loop_cfg_t) + $bits(qual_cfg_t) + $bits(est_cfg_t);
  localparam int FG_W = NUM_CH * (OFF_W + GAIN_W + SKEW_W);
  localparam int HELD_W = $bits(mode_e) + 3 + WIN_LOG2_W + CFG_W + FG_W + IRQ_W;

  logic [HELD_W-1:0] held;

  assign held = {
    mode_r,
    loop_en_r,
    win_log2_r,
    loop_cfg_r,
    qual_cfg_r,
    est_cfg_r,
    fg_off_r,
    fg_gain_r,
    fg_skew_r,
    irq_en_r
  };

  // apb response
  a_pready_in_access :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable);
  a_pslverr_with_pready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  a_prdata_only_on_read :
  assert property (@(posedge i_clk) (o_prdata != '0) |-> o_pready && !i_pwrite);
  a_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_r && o_pready && !i_pwrite |-> $past(
      i_psel && i_penable && !i_pwrite && !o_pready
  ));
  a_write_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_r && i_psel && i_penable && i_pwrite |-> o_pready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq && o_prdata == '0);
  a_no_setup_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !xfer_r |-> o_pready && o_pslverr && o_prdata == '0 && !wr_en);

  // an erroring write changes no register
  a_error_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr && i_pwrite |=> $stable(held));
  a_config_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      held
  ) |-> $past(
      wr_en
  ));
  a_error_no_apply :
  assert property (@(posedge i_clk) o_pslverr |-> !o_apply);
  a_apply_is_write :
  assert property (@(posedge i_clk) o_apply |-> o_pready && i_pwrite && !o_pslverr);

  // held fields stay legal
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r != 2'd3);
  a_win_log2_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_log2_r >= WIN_LOG2_W'(WIN_LOG2_MIN) && win_log2_r <= WIN_LOG2_W'(WIN_LOG2_MAX));
  a_conv_windows_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loop_cfg_r.conv_windows != '0);
  a_conv_epochs_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) est_cfg_r.conv_epochs != '0);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_fg_legal
    a_fg_off_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_clamp(
        32'($signed(fg_off_r[c])), OFF_CLAMP
    ));
    a_fg_gain_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_clamp(
        32'($signed(fg_gain_r[c])), GAIN_CLAMP
    ));
    a_fg_skew_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_clamp(
        32'($signed(fg_skew_r[c])), SKEW_CLAMP
    ));
  end

  // interrupt line and status
  a_irq_matches :
  assert property (@(posedge i_clk) o_irq == (i_rst_n && (|(irq_status_r & irq_en_r))));
  a_irq_event_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_set[IRQ_SATURATION] |=> irq_status_r[IRQ_SATURATION]);
  a_est_sat_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_sat |=> irq_status_r[IRQ_SATURATION] && sticky_misc_r[SM_EST_SAT]);
  a_freeze_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_freeze |=> irq_status_r[IRQ_FREEZE] && sticky_misc_r[SM_FREEZE]);
`endif

endmodule
