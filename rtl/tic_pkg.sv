package tic_pkg;

  // stream format
  localparam int LANES = 16;
  localparam int LANE_W = 4;
  localparam int OUT_W = 16;
  localparam int LATENCY = 12;
  localparam int INGEST_STAGES = 4;
  localparam int DIFF_STAGES = LATENCY - INGEST_STAGES;

  // corrected sample before the skew term, two fraction bits below the output lsb
  localparam int Z_W = 18;
  localparam int Z_FRAC = 2;

  // differentiator coefficients
  localparam int H_FRAC = 14;
  localparam int MAX_HALF_TAPS = 11;

  // coefficient formats
  localparam int OFF_W = 14;
  localparam int GAIN_W = 16;
  localparam int SKEW_W = 13;
  localparam int OFF_FRAC = 6;
  localparam int GAIN_FRAC = 18;
  localparam int SKEW_FRAC = 16;
  localparam int OFF_CLAMP = 4096;
  localparam int GAIN_CLAMP = 15729;
  localparam int SKEW_CLAMP = 1638;

  // loop state keeps extra fraction bits below the active lsb
  localparam int STATE_FRAC = 10;
  localparam int OFF_STATE_W = OFF_W + STATE_FRAC;
  localparam int GAIN_STATE_W = GAIN_W + STATE_FRAC;
  localparam int SKEW_STATE_W = SKEW_W + STATE_FRAC;

  // statistics
  localparam int S_W = 13;
  localparam int ACC_W = 48;
  localparam int BLOCK_LOG2 = 8;
  localparam int WIN_LOG2_W = 5;
  localparam int WIN_LOG2_MIN = 12;
  localparam int WIN_LOG2_MAX = 24;
  localparam int WIN_LOG2_RESET = 12;
  localparam int WORD_CNT_W = 26;

  // statistics operand, s = min(floor((y + 4) / 8), 4095)
  function automatic logic signed [S_W-1:0] round_to_s(input logic [OUT_W-1:0] y);
    logic [OUT_W:0] biased;
    logic [  S_W:0] shifted;
    biased  = {y[OUT_W-1], y} + (OUT_W + 1)'(4);
    shifted = (S_W + 1)'(biased >> (OUT_W - S_W));
    if (shifted[S_W:S_W-1] == 2'b01) begin
      return {1'b0, {(S_W - 1) {1'b1}}};
    end
    return shifted[S_W-1:0];
  endfunction

  // block sums over 2^BLOCK_LOG2 samples of one channel
  localparam int BLK_S1_W = S_W + BLOCK_LOG2;
  localparam int BLK_S2_W = 2 * S_W + BLOCK_LOG2;
  localparam int BLK_CNT_W = 9;

  // a block with more overranged words than BLK_WORDS >> OVR_BLOCK_SHIFT is blind
  localparam int OVR_BLOCK_SHIFT = 6;

  // sub-block tone test and the statistics delay that waits for its verdicts
  localparam int SUB_WORDS_LOG2 = 3;
  localparam int QUAL_DELAY = 21;

  // loop engine
  localparam int LOOP_CYCLES_MAX = 512;

  typedef enum logic [1:0] {
    MODE_BYPASS   = 2'd0,
    MODE_FROZEN   = 2'd1,
    MODE_TRACKING = 2'd2
  } mode_e;

  // per-loop enables
  localparam int EN_OFF = 0;
  localparam int EN_GAIN = 1;
  localparam int EN_SKEW = 2;

  // flags that travel with every word from the pipeline head
  typedef struct packed {
    logic valid;
    logic wstart;
    logic bypass;
    logic apply;
    logic tracking;
    logic restart;
  } word_tag_t;

  typedef struct packed {
    logic [3:0]  ko;
    logic [3:0]  kg;
    logic [3:0]  ks;
    logic [4:0]  kl;
    logic [15:0] conv_off;
    logic [15:0] conv_gain;
    logic [15:0] conv_skew;
    logic [7:0]  conv_windows;
  } loop_cfg_t;

  typedef struct packed {
    logic [23:0] pow_min;
    logic [15:0] tone_th;
    logic [15:0] rho_dc_th;
    logic [15:0] rho_nyq_th;
    logic [7:0]  gate_max;
    logic [7:0]  min_fill;
  } qual_cfg_t;

  // spectral estimator settings and readback widths
  typedef struct packed {
    logic [3:0] est_log2;
    logic [3:0] est_cold_log2;
    logic [4:0] floor_log2;
    logic [4:0] hold_log2;
    logic [1:0] kg_cold;
    logic [1:0] ks_cold;
    logic [3:0] n_cold;
    logic [3:0] conv_epochs;
  } est_cfg_t;

  localparam int EST_EPOCH_W = 16;
  localparam int EST_USED_W = 16;
  localparam int EST_DROP_W = 32;

  // block verdict reasons
  localparam int BR_EMPTY = 0;
  localparam int BR_OVR = 1;
  localparam int BR_SILENCE = 2;
  localparam int BR_TONE_DC = 3;
  localparam int BR_TONE_ALT = 4;
  localparam int BR_RHO_DC = 5;
  localparam int BR_RHO_NYQ = 6;
  localparam int BR_W = 7;

  // window verdict reasons
  localparam int WR_FILL = 0;
  localparam int WR_GATE = 1;
  localparam int WR_SAT = 2;
  localparam int WR_BYPASS = 3;
  localparam int WR_NOT_TRACKING = 4;
  localparam int WR_APPLY = 5;
  localparam int WR_W = 6;

  // reset values
  localparam logic [3:0] KO_RESET = 4'd8;
  localparam logic [3:0] KG_RESET = 4'd1;
  localparam logic [3:0] KS_RESET = 4'd1;
  localparam logic [4:0] KL_RESET = 5'd0;
  localparam int CONV_OFF_RESET_12 = 16384;
  localparam logic [15:0] CONV_GAIN_RESET = 16'd32768;
  localparam logic [15:0] CONV_SKEW_RESET = 16'd4096;
  localparam logic [7:0] CONV_WINDOWS_RESET = 8'd48;
  localparam logic [23:0] POW_MIN_RESET = 24'd64;
  localparam logic [15:0] TONE_TH_RESET = 16'd19661;
  localparam logic [15:0] RHO_DC_TH_RESET = 16'd65208;
  localparam logic [15:0] RHO_NYQ_TH_RESET = 16'd55706;
  localparam logic [7:0] GATE_MAX_RESET = 8'd128;
  localparam logic [7:0] MIN_FILL_RESET = 8'd16;
  localparam logic [3:0] EST_LOG2_RESET = 4'd4;
  localparam logic [3:0] EST_COLD_LOG2_RESET = 4'd4;
  localparam logic [4:0] FLOOR_LOG2_RESET = 5'd16;
  localparam logic [4:0] HOLD_LOG2_RESET = 5'd6;
  localparam logic [1:0] KG_COLD_RESET = 2'd0;
  localparam logic [1:0] KS_COLD_RESET = 2'd0;
  localparam logic [3:0] N_COLD_RESET = 4'd6;
  localparam logic [3:0] CONV_EPOCHS_RESET = 4'd3;

  // the offset unit follows the input lsb, so the threshold scales with DATA_W
  function automatic logic [15:0] conv_off_reset(input int data_w);
    longint scaled;
    if (data_w >= 12) begin
      scaled = longint'(CONV_OFF_RESET_12) << (data_w - 12);
    end else begin
      scaled = longint'(CONV_OFF_RESET_12) >> (12 - data_w);
    end
    return (scaled > 65535) ? 16'hFFFF : 16'(scaled);
  endfunction

  // register map, byte addresses
  localparam int APB_ADDR_W = 12;
  localparam logic [31:0] BLOCK_ID = 32'h5449_4143;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0001;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CONFIG = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_APPLY = 12'h014;
  localparam logic [11:0] REG_WINDOW = 12'h018;
  localparam logic [11:0] REG_STEP = 12'h020;
  localparam logic [11:0] REG_CONV_OFF = 12'h024;
  localparam logic [11:0] REG_CONV_GAIN = 12'h028;
  localparam logic [11:0] REG_CONV_SKEW = 12'h02C;
  localparam logic [11:0] REG_CONV_WIN = 12'h030;
  localparam logic [11:0] REG_POW_MIN = 12'h040;
  localparam logic [11:0] REG_TONE_TH = 12'h044;
  localparam logic [11:0] REG_RHO_DC_TH = 12'h048;
  localparam logic [11:0] REG_RHO_NYQ_TH = 12'h04C;
  localparam logic [11:0] REG_GATE_MAX = 12'h050;
  localparam logic [11:0] REG_MIN_FILL = 12'h054;
  localparam logic [11:0] REG_FG_OFF = 12'h100;
  localparam logic [11:0] REG_FG_GAIN = 12'h140;
  localparam logic [11:0] REG_FG_SKEW = 12'h180;
  localparam logic [11:0] REG_ACT_OFF = 12'h200;
  localparam logic [11:0] REG_ACT_GAIN = 12'h240;
  localparam logic [11:0] REG_ACT_SKEW = 12'h280;
  localparam logic [11:0] REG_EPOCH = 12'h2C0;
  localparam logic [11:0] REG_WIN_COUNT = 12'h2C4;
  localparam logic [11:0] REG_SNAP = 12'h400;
  localparam logic [11:0] REG_SNAP_CNT = 12'h600;
  localparam logic [11:0] REG_SNAP_INFO = 12'h604;
  localparam logic [11:0] REG_SNAP_GATED = 12'h608;
  localparam logic [11:0] REG_STATUS = 12'h700;
  localparam logic [11:0] REG_STICKY_OVR = 12'h704;
  localparam logic [11:0] REG_STICKY_OSAT = 12'h708;
  localparam logic [11:0] REG_STICKY_MISC = 12'h70C;
  localparam logic [11:0] REG_IRQ_EN = 12'h710;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h714;
  localparam logic [11:0] REG_EST_CFG = 12'h060;
  localparam logic [11:0] REG_EST_SCHED = 12'h064;
  localparam logic [11:0] REG_EST_EPOCH = 12'h2D0;
  localparam logic [11:0] REG_EST_USED = 12'h2D4;
  localparam logic [11:0] REG_EST_DROP = 12'h2D8;
  localparam logic [11:0] REG_EST_HELD = 12'h2DC;

  // per-channel snapshot record, eight words
  localparam int SNAP_STRIDE = 32;

  // sticky misc bits
  localparam int SM_ACC_SAT = 0;
  localparam int SM_CLAMP_OFF = 1;
  localparam int SM_CLAMP_GAIN = 2;
  localparam int SM_CLAMP_SKEW = 3;
  localparam int SM_FREEZE = 4;
  localparam int SM_EST_SAT = 5;

  // interrupt bits
  localparam int IRQ_CONVERGED = 0;
  localparam int IRQ_SATURATION = 1;
  localparam int IRQ_FREEZE = 2;
  localparam int IRQ_W = 3;

  // spectral estimator transform
  localparam int EST_WORDS_LOG2 = 5;
  localparam int EST_X_W = 16;
  localparam int EST_Y_W = 16;
  localparam int EST_EXP_W = 5;
  localparam int EST_BIN_IDX_W = 8;

  // bins within this circular distance of a multiple of 512 / NUM_CH carry no pairs
  localparam int EST_MASK = 2;

  // one block every EST_PERIOD word slots, captured at slot 512 + 8 lf[4:0] of the period
  // counter, moved back so that it stays in one qualifier block, lf a 16-bit Galois LFSR
  localparam int EST_PERIOD_LOG2 = 10;
  localparam int EST_CAPTURE_COUNT = 512;
  localparam int EST_LFSR_W = 16;
  localparam logic [EST_LFSR_W-1:0] EST_LFSR_TAPS = 16'hB400;
  localparam logic [EST_LFSR_W-1:0] EST_LFSR_SEED = 16'h0001;
  localparam int EST_LFSR_STEPS = 8;
  localparam int EST_OFFSET_BITS = 5;
  localparam int EST_OFFSET_STEP = 8;

  // a block completes this many word slots after its capture start
  localparam int EST_COMPLETE_SLOTS = 2112;

  // spectrum rows: row c holds bins c + j * 512 / NUM_CH, j = 0 .. NUM_CH - 1, for
  // c = 0 .. 256 / NUM_CH, so every pass step finds its bin and its partners in one row
  localparam int EST_ROW_IDX_W = 7;

  function automatic int est_rows(input int num_ch);
    return 256 / num_ch + 1;
  endfunction

  typedef struct packed {
    logic signed [EST_Y_W-1:0] im;
    logic signed [EST_Y_W-1:0] re;
  } est_cplx_t;

  // per-block cross-spectral sums of one mode, tic_est_xspec to tic_est_ctrl
  localparam int EST_U_W = 40;
  localparam int EST_V_W = 48;
  localparam int EST_S2_W = 56;

  typedef struct packed {
    logic signed [EST_S2_W-1:0] s2;
    logic signed [EST_V_W-1:0]  s1;
    logic signed [EST_U_W-1:0]  s0;
    logic signed [EST_V_W-1:0]  v_im;
    logic signed [EST_V_W-1:0]  v_re;
    logic signed [EST_U_W-1:0]  u_im;
    logic signed [EST_U_W-1:0]  u_re;
  } est_blk_sums_t;

  // epoch sums and solve results of the spectral estimator
  localparam int EST_SUM_W = 64;
  localparam int EST_SUMS = 7;
  localparam int EST_SEL_W = 4;
  localparam int EST_HOLD_W = 6;
  localparam int EST_GE_W = 37;
  localparam int EST_TE_W = 35;

  // the seven sums of a mode, then the beat sums and count, which take no mode
  typedef enum logic [EST_SEL_W-1:0] {
    SUM_URE  = 4'd0,
    SUM_UIM  = 4'd1,
    SUM_VRE  = 4'd2,
    SUM_VIM  = 4'd3,
    SUM_S0   = 4'd4,
    SUM_S1   = 4'd5,
    SUM_S2   = 4'd6,
    SUM_BPRE = 4'd7,
    SUM_BPIM = 4'd8,
    SUM_BQ   = 4'd9,
    SUM_BTRE = 4'd10,
    SUM_BTIM = 4'd11,
    SUM_BN   = 4'd12,
    SUM_BTQ  = 4'd13
  } est_sum_e;

  // beat: line found in the last EST_BEAT_FORM cycles of weight forming
  localparam int EST_BEAT_FORM = 48;
  localparam int EST_BEAT_BINS = 2;
  localparam int EST_BEAT_FRAC = 6;
  localparam int EST_BEAT_LO = 4;
  localparam int EST_BEAT_HI = 252;
  localparam int EST_BEAT_RISE_LOG2 = 6;
  localparam int EST_BEAT_EXP_MAX = 3;
  localparam int EST_BEAT_N_W = 16;
  localparam int EST_BEAT_FQ_W = 14;
  localparam int EST_BEAT_F_W = 20;
  localparam int EST_BEAT_MODE_W = 4;
  localparam int EST_BEAT_P_W = 31;
  localparam int EST_BEAT_Q_W = 30;
  localparam int EST_BEAT_T_W = 45;
  localparam int EST_BEAT_TQ_W = 44;

  // beat context, in force with the weights of the same forming
  typedef struct packed {
    logic                       valid;
    logic [EST_BIN_IDX_W-1:0]   bin;
    logic [EST_BEAT_MODE_W-1:0] mode;
    logic                       mirror;
    logic [EST_BEAT_FQ_W-1:0]   freq;
    logic [EST_BEAT_F_W-1:0]    factor;
  } est_beat_ctx_t;

  // beat values of one block, tic_est_xspec to tic_est_ctrl
  typedef struct packed {
    logic                           valid;
    logic [EST_BEAT_TQ_W-1:0]       t_q;
    logic signed [EST_BEAT_T_W-1:0] t_im;
    logic signed [EST_BEAT_T_W-1:0] t_re;
    logic [EST_BEAT_Q_W-1:0]        q;
    logic signed [EST_BEAT_P_W-1:0] p_im;
    logic signed [EST_BEAT_P_W-1:0] p_re;
  } est_beat_blk_t;

  // settings of the epoch update in the loop engine
  typedef struct packed {
    logic [EST_HOLD_W-1:0] hold_log2;
    logic [3:0]            kg_cold;
    logic [3:0]            ks_cold;
    logic [7:0]            n_cold;
    logic [7:0]            conv_epochs;
  } est_loop_cfg_t;

endpackage
