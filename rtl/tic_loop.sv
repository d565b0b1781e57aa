module tic_loop
  import tic_pkg::*;
#(
    parameter  int NUM_CH = 8,
    parameter  int DATA_W = 12,
    localparam int CH_W   = $clog2(NUM_CH),
    localparam int MODES  = NUM_CH / 2,
    localparam int MODE_W = MODES > 1 ? $clog2(MODES) : 1
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  loop_cfg_t                                          i_cfg,
    input  est_loop_cfg_t                                      i_est_cfg,
    input  logic          [             2:0]                   i_loop_en,
    input  logic                                               i_verdict_valid,
    input  logic                                               i_eligible,
    input  logic                                               i_epoch_end,
    input  logic                                               i_cold_restart,
    input  logic                                               i_override,
    input  logic          [      NUM_CH-1:0][       ACC_W-1:0] i_snap_s1,
    input  logic          [      NUM_CH-1:0][       ACC_W-1:0] i_snap_s2,
    input  logic          [  WORD_CNT_W-1:0]                   i_snap_cnt,
    input  logic          [      NUM_CH-1:0][ OFF_STATE_W-1:0] i_state_off,
    input  logic          [      NUM_CH-1:0][GAIN_STATE_W-1:0] i_state_gain,
    input  logic          [      NUM_CH-1:0][SKEW_STATE_W-1:0] i_state_skew,
    input  est_beat_ctx_t                                      i_beat,
    output logic                                               o_sum_rd,
    output logic          [      MODE_W-1:0]                   o_sum_mode,
    output est_sum_e                                           o_sum_sel,
    input  logic          [   EST_SUM_W-1:0]                   i_sum_data,
    output logic                                               o_loop_start,
    output logic                                               o_loop_done,
    output logic                                               o_shd_we,
    output logic          [        CH_W-1:0]                   o_shd_ch,
    output logic          [ OFF_STATE_W-1:0]                   o_shd_off,
    output logic          [GAIN_STATE_W-1:0]                   o_shd_gain,
    output logic          [SKEW_STATE_W-1:0]                   o_shd_skew,
    output logic                                               o_converged,
    output logic          [             2:0]                   o_clamp_hit,
    output logic                                               o_cold,
    output logic          [       MODES-1:0]                   o_est_held,
    output logic                                               o_gs_update
);

  // arithmetic widths
  localparam int REC_W = 24;
  localparam int MUL_W = 26;
  localparam int PROD_W = 2 * MUL_W;
  localparam int MEAN_W = 25;
  localparam int OFF_STEP_W = 25;
  localparam int N_W = WORD_CNT_W + 2;
  localparam int EXP_W = 8;
  localparam int WIDE_W = 80;
  localparam int X_W = 32;
  localparam int STEP_W = 31;
  localparam int GAIN_SUM_W = GAIN_STATE_W + CH_W;
  localparam int SKEW_SUM_W = SKEW_STATE_W + CH_W;
  localparam int CNT_W = 7;
  localparam int CONV_CNT_W = 8;
  localparam int COLD_CNT_W = 8;
  localparam int CYCLE_W = 11;
  localparam int UPD_STAGES = 6;
  localparam int NUM_PAR = 3;

  // fixed shift of the means
  localparam int MEAN_SHIFT = 23;

  // an epoch run waits for the solve, whose length is fixed by NUM_CH
  localparam int SOLVE_CYCLES = 62 + MODES * (67 + 4 * NUM_CH) + 3 * NUM_CH + 4;
  localparam int RUN_CYCLES_MAX = LOOP_CYCLES_MAX + SOLVE_CYCLES;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic signed [X_W-1:0] x_t;

  // clamps in state units
  localparam x_t OFF_LIM = x_t'(OFF_CLAMP) <<< STATE_FRAC;
  localparam x_t GAIN_LIM = x_t'(GAIN_CLAMP) <<< STATE_FRAC;
  localparam x_t SKEW_LIM = x_t'(SKEW_CLAMP) <<< STATE_FRAC;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_START,
    PH_SCALARS,
    PH_SHIFTS,
    PH_RECIP_N,
    PH_MEANS,
    PH_WAIT_SOLVE,
    PH_UPDATE,
    PH_MEAN_REMOVE,
    PH_WRITE,
    PH_FINISH
  } phase_e;

  function automatic wide_t shift_down(input wide_t value, input exp_t amount);
    if (amount >= 0) begin
      return value >>> amount;
    end
    return value <<< (-amount);
  endfunction

  function automatic wide_t round_down(input wide_t value, input exp_t amount);
    wide_t half;
    if (amount > 0) begin
      half = wide_t'(1) <<< (amount - 1);
      return (value + half) >>> amount;
    end
    return shift_down(value, amount);
  endfunction

  function automatic wide_t saturate(input wide_t value, input int width);
    wide_t top;
    top = (wide_t'(1) <<< (width - 1)) - 1;
    if (value > top) begin
      return top;
    end
    if (value < -top - 1) begin
      return -top - 1;
    end
    return value;
  endfunction

  function automatic exp_t lead_one(input wide_t value);
    exp_t pos;
    pos = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) begin
        pos = exp_t'(i);
      end
    end
    return pos;
  endfunction

  // the leading one is forced so that a void window still hands the divider a legal
  // denominator, and the quotient of such a window is never used
  function automatic logic [REC_W-1:0] normalise(input wide_t value, input exp_t lead);
    return REC_W'(shift_down(value, lead - exp_t'(REC_W - 1))) | (REC_W'(1) << (REC_W - 1));
  endfunction

  function automatic x_t magnitude(input x_t value);
    return value[X_W-1] ? -value : value;
  endfunction

  // sequencer
  phase_e                                       phase_r;
  logic        [       CNT_W-1:0]               count_r;
  loop_cfg_t                                    cfg_r;
  logic        [             3:0]               kg_cold_r;
  logic        [             3:0]               ks_cold_r;
  logic        [  CONV_CNT_W-1:0]               conv_epochs_r;
  logic        [             2:0]               loop_en_r;
  logic        [             2:0]               en_r;
  logic                                         epoch_r;
  logic                                         cold_run_r;
  logic                                         idle;
  logic                                         trigger;
  logic        [       CNT_W-1:0]               phase_ops;
  logic                                         issuing;
  logic                                         pipe_empty;
  logic                                         upd_empty;

  // window scalars
  logic        [         N_W-1:0]               n_r;
  logic        [       ACC_W-2:0]               w2_r;
  logic        [       ACC_W-2:0]               s2_or;
  exp_t                                         exp_diff;
  exp_t                                         mean_exp;
  exp_t                                         en_exp_r;
  exp_t                                         l_exp_r;
  exp_t                                         sa_r;
  logic                                         void_r;
  logic        [       REC_W-1:0]               rn_r;
  logic signed [  GAIN_SUM_W-1:0]               gain_sum_r;
  logic signed [  SKEW_SUM_W-1:0]               skew_sum_r;
  logic signed [GAIN_STATE_W-1:0]               gain_mean_r;
  logic signed [SKEW_STATE_W-1:0]               skew_mean_r;

  // per-channel results
  logic signed [      MEAN_W-1:0]               mean_r            [    NUM_CH];
  logic signed [ OFF_STATE_W-1:0]               off_new_r         [    NUM_CH];
  logic signed [GAIN_STATE_W-1:0]               gain_new_r        [    NUM_CH];
  logic signed [SKEW_STATE_W-1:0]               skew_new_r        [    NUM_CH];

  // multiplier pipeline
  logic                                         issue_valid;
  logic        [        CH_W-1:0]               issue_ch;
  logic                                         mul_valid_r;
  logic        [        CH_W-1:0]               mul_ch_r;
  logic signed [       MUL_W-1:0]               mul_a_r;
  logic signed [       MUL_W-1:0]               mul_b_r;
  logic                                         prod_valid_r;
  logic        [        CH_W-1:0]               prod_ch_r;
  logic signed [      PROD_W-1:0]               prod_r;

  // divider
  logic                                         div_start;
  logic                                         div_busy;
  logic                                         div_done;
  logic        [       REC_W-1:0]               div_quo;

  // solve
  logic                                         solve_start;
  logic                                         solve_busy;
  logic                                         solve_done;
  logic                                         solve_done_r;
  logic                                         solve_update;
  logic        [      NUM_CH-1:0][EST_GE_W-1:0] solve_ge;
  logic        [      NUM_CH-1:0][EST_TE_W-1:0] solve_te;

  // update pipeline
  logic        [        CH_W-1:0]               count_ch;
  logic        [             3:0]               gain_step_log2;
  logic        [             3:0]               skew_step_log2;
  logic        [  UPD_STAGES-1:0]               upd_valid_r;
  logic        [        CH_W-1:0]               upd_ch_r          [UPD_STAGES];
  logic                                         off_skip;
  logic signed [  OFF_STEP_W-1:0]               off_step;
  logic signed [      EST_GE_W:0]               upd_gain_rnd_r;
  logic signed [      EST_TE_W:0]               upd_skew_rnd_r;
  logic signed [      STEP_W-1:0]               upd_gain_step_r;
  logic signed [      STEP_W-1:0]               upd_skew_step_r;
  x_t                                           upd_x1_r          [   NUM_PAR];
  x_t                                           upd_x1_hold_r     [   NUM_PAR];
  x_t                                           upd_leak_r        [   NUM_PAR];
  x_t                                           upd_x2_r          [   NUM_PAR];
  x_t                                           upd_x3_r          [   NUM_PAR];
  logic        [     NUM_PAR-1:0]               upd_hit_r;
  logic        [     NUM_PAR-1:0]               hit_acc_r;
  x_t                                           par_lim           [   NUM_PAR];

  // write stage
  logic                                         wr_valid_r;
  logic        [        CH_W-1:0]               wr_ch_r;
  logic signed [ OFF_STATE_W-1:0]               wr_off_r;
  logic signed [GAIN_STATE_W-1:0]               wr_gain_r;
  logic signed [SKEW_STATE_W-1:0]               wr_skew_r;
  x_t                                           wr_diff_r         [   NUM_PAR];
  x_t                                           old_off;
  x_t                                           old_gain;
  x_t                                           old_skew;

  // convergence and step schedule
  logic        [     NUM_PAR-1:0]               par_quiet;
  logic                                         off_quiet_now;
  logic                                         epoch_quiet_now;
  logic                                         off_quiet_acc_r;
  logic                                         epoch_quiet_acc_r;
  logic        [  CONV_CNT_W-1:0]               conv_cnt_r;
  logic        [  CONV_CNT_W-1:0]               conv_cnt_nxt;
  logic        [  CONV_CNT_W-1:0]               epoch_cnt_r;
  logic        [  CONV_CNT_W-1:0]               epoch_cnt_nxt;
  logic                                         updating;
  logic                                         epoch_met;
  logic        [  COLD_CNT_W-1:0]               cold_cnt_r;
  logic                                         cold_restart_r;
  logic                                         override_r;
  logic                                         converged_r;
  logic        [     NUM_PAR-1:0]               clamp_hit_r;
  logic                                         done_r;

  assign par_lim[EN_OFF]  = OFF_LIM;
  assign par_lim[EN_GAIN] = GAIN_LIM;
  assign par_lim[EN_SKEW] = SKEW_LIM;

  // phase control
  assign idle    = phase_r == PH_IDLE;
  assign trigger = idle && i_verdict_valid && i_eligible;

  always_comb begin
    case (phase_r)
      PH_MEANS:  phase_ops = CNT_W'(NUM_CH);
      PH_UPDATE: phase_ops = CNT_W'(NUM_CH);
      PH_WRITE:  phase_ops = CNT_W'(NUM_CH);
      default:   phase_ops = '0;
    endcase
  end

  assign issuing    = count_r < phase_ops;
  assign pipe_empty = !(mul_valid_r || prod_valid_r);
  assign upd_empty  = upd_valid_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      count_r <= '0;
      epoch_r <= 1'b0;
    end else begin
      if (issuing) begin
        count_r <= count_r + 1'b1;
      end
      case (phase_r)
        PH_IDLE: begin
          if (trigger) begin
            phase_r <= PH_START;
            epoch_r <= i_epoch_end;
          end
        end
        PH_START:   phase_r <= PH_SCALARS;
        PH_SCALARS: phase_r <= PH_SHIFTS;
        PH_SHIFTS:  phase_r <= PH_RECIP_N;
        PH_RECIP_N: begin
          if (div_done) begin
            phase_r <= PH_MEANS;
            count_r <= '0;
          end
        end
        PH_MEANS: begin
          if (!issuing && pipe_empty) begin
            phase_r <= PH_WAIT_SOLVE;
          end
        end
        PH_WAIT_SOLVE: begin
          if (!epoch_r || solve_done_r) begin
            phase_r <= PH_UPDATE;
            count_r <= '0;
          end
        end
        PH_UPDATE: begin
          if (!issuing && upd_empty) begin
            phase_r <= PH_MEAN_REMOVE;
          end
        end
        PH_MEAN_REMOVE: begin
          phase_r <= PH_WRITE;
          count_r <= '0;
        end
        PH_WRITE: begin
          if (count_r == CNT_W'(NUM_CH - 1)) begin
            phase_r <= PH_FINISH;
          end
        end
        PH_FINISH:  phase_r <= PH_IDLE;
        default:    phase_r <= PH_IDLE;
      endcase
    end
  end

  // reciprocal of N
  assign div_start = phase_r == PH_SHIFTS;

  tic_loop_recip #(
      .REC_W(REC_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_den  (normalise(wide_t'(n_r), en_exp_r)),
      .o_busy (div_busy),
      .o_done (div_done),
      .o_quo  (div_quo)
  );

  // mode solve of an epoch run, beside the offset phases
  assign solve_start = phase_r == PH_START && epoch_r;

  tic_loop_solve #(
      .NUM_CH(NUM_CH)
  ) u_solve (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (solve_start),
      .i_hold_log2(i_est_cfg.hold_log2),
      .i_beat     (i_beat),
      .o_sum_rd   (o_sum_rd),
      .o_sum_mode (o_sum_mode),
      .o_sum_sel  (o_sum_sel),
      .i_sum_data (i_sum_data),
      .o_busy     (solve_busy),
      .o_done     (solve_done),
      .o_ge       (solve_ge),
      .o_te       (solve_te),
      .o_held     (o_est_held),
      .o_update   (solve_update)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_done_r <= 1'b0;
    end else if (phase_r == PH_START) begin
      solve_done_r <= 1'b0;
    end else if (solve_done) begin
      solve_done_r <= 1'b1;
    end
  end

  // window scalars
  always_comb begin
    s2_or = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!i_snap_s2[c][ACC_W-1]) begin
        s2_or = s2_or | i_snap_s2[c][ACC_W-2:0];
      end
    end
  end

  assign exp_diff = l_exp_r + exp_t'(1) - en_exp_r;
  assign mean_exp = (exp_diff + exp_t'(1)) >>> 1;

  always_ff @(posedge i_clk) begin
    case (phase_r)
      PH_START: begin
        cfg_r         <= i_cfg;
        kg_cold_r     <= i_est_cfg.kg_cold;
        ks_cold_r     <= i_est_cfg.ks_cold;
        conv_epochs_r <= i_est_cfg.conv_epochs;
        loop_en_r     <= i_loop_en;
        en_r          <= i_loop_en & (epoch_r ? 3'b111 : 3'(1 << EN_OFF));
        en_r[EN_OFF]  <= i_loop_en[EN_OFF] && !off_skip;
        cold_run_r    <= o_cold;
        n_r           <= N_W'(i_snap_cnt) << (4 - CH_W);
        w2_r          <= s2_or;
      end
      PH_SCALARS: begin
        en_exp_r <= lead_one(wide_t'(n_r));
        l_exp_r  <= lead_one(wide_t'(w2_r));
        void_r   <= n_r == '0;
      end
      PH_SHIFTS: begin
        sa_r <= en_exp_r + mean_exp - exp_t'(REC_W - 1);
      end
      PH_WAIT_SOLVE: begin
        // an epoch with every mode held leaves gain and skew as committed
        if (epoch_r && solve_done_r && !solve_update) begin
          en_r[EN_GAIN] <= 1'b0;
          en_r[EN_SKEW] <= 1'b0;
        end
      end
      PH_MEAN_REMOVE: begin
        gain_mean_r <= GAIN_STATE_W'(round_down(wide_t'(gain_sum_r), exp_t'(CH_W)));
        skew_mean_r <= SKEW_STATE_W'(round_down(wide_t'(skew_sum_r), exp_t'(CH_W)));
      end
      default: ;
    endcase
    if (div_done) begin
      rn_r <= div_quo;
    end
  end

  // channel means
  assign issue_valid = phase_r == PH_MEANS && issuing;
  assign issue_ch    = count_r[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r  <= 1'b0;
      prod_valid_r <= 1'b0;
    end else begin
      mul_valid_r  <= issue_valid;
      prod_valid_r <= mul_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_ch_r  <= issue_ch;
    mul_a_r   <= MUL_W'(saturate(shift_down(wide_t'(signed'(i_snap_s1[issue_ch])), sa_r), MEAN_W));
    mul_b_r   <= MUL_W'(rn_r);
    prod_ch_r <= mul_ch_r;
    prod_r    <= mul_a_r * mul_b_r;
    if (prod_valid_r) begin
      mean_r[prod_ch_r] <= void_r ? '0 :
          MEAN_W'(saturate(round_down(wide_t'(prod_r), exp_t'(MEAN_SHIFT)), MEAN_W));
    end
  end

  // update pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= '0;
    end else begin
      upd_valid_r <= {upd_valid_r[UPD_STAGES-2:0], phase_r == PH_UPDATE && issuing};
    end
  end

  assign count_ch       = count_r[CH_W-1:0];
  assign gain_step_log2 = cold_run_r ? kg_cold_r : cfg_r.kg;
  assign skew_step_log2 = cold_run_r ? ks_cold_r : cfg_r.ks;

  // offset step, ready with upd_ch_r[1]
  tic_loop_off_step #(
      .DATA_W(DATA_W),
      .EXP_W (EXP_W),
      .MEAN_W(MEAN_W),
      .STEP_W(OFF_STEP_W)
  ) u_off_step (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cold_restart(i_cold_restart),
      .i_start       (phase_r == PH_START),
      .i_off_en      (i_loop_en[EN_OFF]),
      .i_ko          (cfg_r.ko),
      .i_load_ko     (phase_r == PH_SCALARS),
      .i_load_shift  (phase_r == PH_SHIFTS),
      .i_mean_exp    (mean_exp),
      .i_mean        (mean_r[count_ch]),
      .o_skip        (off_skip),
      .o_step        (off_step)
  );

  always_ff @(posedge i_clk) begin
    // steps
    upd_ch_r[0] <= count_ch;
    upd_gain_rnd_r <= (EST_GE_W + 1)'(round_down(
        wide_t'(signed'(solve_ge[count_ch])), exp_t'(gain_step_log2)
    ));
    upd_skew_rnd_r <= (EST_TE_W + 1)'(round_down(
        wide_t'(signed'(solve_te[count_ch])), exp_t'(skew_step_log2)
    ));

    // a step past 2^30 takes the state far beyond its clamp with or without the saturation,
    // so the saturation changes no written value and keeps x1 within 32 bits
    upd_ch_r[1] <= upd_ch_r[0];
    upd_gain_step_r <= STEP_W'(saturate(wide_t'(upd_gain_rnd_r), STEP_W));
    upd_skew_step_r <= STEP_W'(saturate(wide_t'(upd_skew_rnd_r), STEP_W));

    // new state before leakage
    upd_ch_r[2] <= upd_ch_r[1];
    upd_x1_r[EN_OFF] <= x_t'(signed'(i_state_off[upd_ch_r[1]])) + x_t'(off_step);
    upd_x1_r[EN_GAIN] <= x_t'(signed'(i_state_gain[upd_ch_r[1]])) - x_t'(upd_gain_step_r);
    upd_x1_r[EN_SKEW] <= x_t'(signed'(i_state_skew[upd_ch_r[1]])) + x_t'(upd_skew_step_r);

    // leakage
    upd_ch_r[3] <= upd_ch_r[2];
    upd_ch_r[4] <= upd_ch_r[3];
    for (int p = 0; p < NUM_PAR; p++) begin
      upd_x1_hold_r[p] <= upd_x1_r[p];
      upd_leak_r[p] <= cfg_r.kl == '0 ? '0 : x_t'(round_down(
          wide_t'(upd_x1_r[p]), exp_t'(cfg_r.kl)
      ));
      upd_x2_r[p] <= upd_x1_hold_r[p] - upd_leak_r[p];
    end

    // clamp
    upd_ch_r[5] <= upd_ch_r[4];
    for (int p = 0; p < NUM_PAR; p++) begin
      upd_x3_r[p]  <= upd_x2_r[p];
      upd_hit_r[p] <= 1'b0;
      if (upd_x2_r[p] > par_lim[p]) begin
        upd_x3_r[p]  <= par_lim[p];
        upd_hit_r[p] <= 1'b1;
      end else if (upd_x2_r[p] < -par_lim[p]) begin
        upd_x3_r[p]  <= -par_lim[p];
        upd_hit_r[p] <= 1'b1;
      end
    end

    // store
    if (upd_valid_r[5]) begin
      off_new_r[upd_ch_r[5]]  <= OFF_STATE_W'(upd_x3_r[EN_OFF]);
      gain_new_r[upd_ch_r[5]] <= GAIN_STATE_W'(upd_x3_r[EN_GAIN]);
      skew_new_r[upd_ch_r[5]] <= SKEW_STATE_W'(upd_x3_r[EN_SKEW]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_START) begin
      gain_sum_r <= '0;
      skew_sum_r <= '0;
      hit_acc_r  <= '0;
    end else if (upd_valid_r[5]) begin
      gain_sum_r <= gain_sum_r + GAIN_SUM_W'(upd_x3_r[EN_GAIN]);
      skew_sum_r <= skew_sum_r + SKEW_SUM_W'(upd_x3_r[EN_SKEW]);
      hit_acc_r  <= hit_acc_r | (upd_hit_r & en_r);
    end
  end

  // shadow writes
  assign old_off  = x_t'(signed'(i_state_off[count_ch]));
  assign old_gain = x_t'(signed'(i_state_gain[count_ch]));
  assign old_skew = x_t'(signed'(i_state_skew[count_ch]));

  always_ff @(posedge i_clk) begin
    wr_ch_r   <= count_ch;
    wr_off_r  <= i_state_off[count_ch];
    wr_gain_r <= i_state_gain[count_ch];
    wr_skew_r <= i_state_skew[count_ch];
    for (int p = 0; p < NUM_PAR; p++) begin
      wr_diff_r[p] <= '0;
    end
    if (en_r[EN_OFF]) begin
      wr_off_r <= off_new_r[count_ch];
      wr_diff_r[EN_OFF] <= x_t'(off_new_r[count_ch]) - old_off;
    end
    if (en_r[EN_GAIN]) begin
      wr_gain_r <= gain_new_r[count_ch] - gain_mean_r;
      wr_diff_r[EN_GAIN] <= x_t'(gain_new_r[count_ch]) - x_t'(gain_mean_r) - old_gain;
    end
    if (en_r[EN_SKEW]) begin
      wr_skew_r <= skew_new_r[count_ch] - skew_mean_r;
      wr_diff_r[EN_SKEW] <= x_t'(skew_new_r[count_ch]) - x_t'(skew_mean_r) - old_skew;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= phase_r == PH_WRITE && issuing;
    end
  end

  // convergence, offset over windows and gain and skew over the epochs that update them
  assign par_quiet[EN_OFF] = magnitude(wr_diff_r[EN_OFF]) < x_t'(cfg_r.conv_off);
  assign par_quiet[EN_GAIN] = magnitude(wr_diff_r[EN_GAIN]) < x_t'(cfg_r.conv_gain);
  assign par_quiet[EN_SKEW] = magnitude(wr_diff_r[EN_SKEW]) < x_t'(cfg_r.conv_skew);
  assign updating = en_r[EN_GAIN] || en_r[EN_SKEW];
  assign off_quiet_now = par_quiet[EN_OFF] || !en_r[EN_OFF];
  assign epoch_quiet_now = (par_quiet[EN_GAIN] || !en_r[EN_GAIN]) &&
      (par_quiet[EN_SKEW] || !en_r[EN_SKEW]);

  always_comb begin
    conv_cnt_nxt = conv_cnt_r;
    if (!(off_quiet_acc_r && off_quiet_now)) begin
      conv_cnt_nxt = '0;
    end else if (conv_cnt_r != '1) begin
      conv_cnt_nxt = conv_cnt_r + 1'b1;
    end
  end

  always_comb begin
    epoch_cnt_nxt = epoch_cnt_r;
    if (updating) begin
      if (!(epoch_quiet_acc_r && epoch_quiet_now)) begin
        epoch_cnt_nxt = '0;
      end else if (epoch_cnt_r != '1) begin
        epoch_cnt_nxt = epoch_cnt_r + 1'b1;
      end
    end
  end

  // with gain and skew both disabled the epochs play no part in CONVERGED
  assign epoch_met = !(loop_en_r[EN_GAIN] || loop_en_r[EN_SKEW]) || epoch_cnt_nxt >= conv_epochs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_quiet_acc_r   <= 1'b0;
      epoch_quiet_acc_r <= 1'b0;
      conv_cnt_r        <= '0;
      epoch_cnt_r       <= '0;
      override_r        <= 1'b0;
      converged_r       <= 1'b0;
      clamp_hit_r       <= '0;
      done_r            <= 1'b0;
    end else begin
      done_r      <= phase_r == PH_FINISH;
      clamp_hit_r <= '0;
      if (phase_r == PH_START) begin
        off_quiet_acc_r   <= 1'b1;
        epoch_quiet_acc_r <= 1'b1;
      end else if (wr_valid_r) begin
        if (!off_quiet_now) begin
          off_quiet_acc_r <= 1'b0;
        end
        if (!epoch_quiet_now) begin
          epoch_quiet_acc_r <= 1'b0;
        end
      end
      if (phase_r == PH_START) begin
        override_r <= 1'b0;
      end else if (i_override) begin
        override_r <= 1'b1;
      end
      if (phase_r == PH_FINISH) begin
        conv_cnt_r <= conv_cnt_nxt;
        epoch_cnt_r <= override_r || i_override ? '0 : epoch_cnt_nxt;
        converged_r <= off_quiet_acc_r && off_quiet_now &&
            conv_cnt_nxt >= cfg_r.conv_windows && epoch_met;
        clamp_hit_r <= hit_acc_r;
      end else if (i_override) begin
        epoch_cnt_r <= '0;
      end
    end
  end

  // step schedule, cold for the first N_COLD updating epochs after a restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cold_cnt_r     <= '0;
      cold_restart_r <= 1'b0;
    end else begin
      if (phase_r == PH_START) begin
        cold_restart_r <= 1'b0;
      end else if (i_cold_restart) begin
        cold_restart_r <= 1'b1;
      end
      if (i_cold_restart) begin
        cold_cnt_r <= '0;
      end else if (phase_r == PH_FINISH && updating && !cold_restart_r) begin
        if (cold_cnt_r != '1) begin
          cold_cnt_r <= cold_cnt_r + 1'b1;
        end
      end
    end
  end

  assign o_cold       = cold_cnt_r < i_est_cfg.n_cold;

  assign o_loop_start = phase_r == PH_START;
  assign o_loop_done  = done_r;
  assign o_shd_we     = wr_valid_r;
  assign o_shd_ch     = wr_ch_r;
  assign o_shd_off    = wr_off_r;
  assign o_shd_gain   = wr_gain_r;
  assign o_shd_skew   = wr_skew_r;
  assign o_converged  = converged_r;

  // the result moves gain or skew, so its swap restarts the estimator epoch
  assign o_gs_update  = epoch_r & (en_r[EN_GAIN] | en_r[EN_SKEW]);
  assign o_clamp_hit  = clamp_hit_r;

`ifndef SYNTHESIS
  logic [CYCLE_W-1:0] cycles_r;
  logic signed [GAIN_SUM_W-1:0] wr_gain_sum_r;
  logic signed [SKEW_SUM_W-1:0] wr_skew_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_loop_start) begin
      cycles_r      <= '0;
      wr_gain_sum_r <= '0;
      wr_skew_sum_r <= '0;
    end else begin
      if (!idle) begin
        cycles_r <= cycles_r + 1'b1;
      end
      if (wr_valid_r) begin
        wr_gain_sum_r <= wr_gain_sum_r + GAIN_SUM_W'(wr_gain_r);
        wr_skew_sum_r <= wr_skew_sum_r + SKEW_SUM_W'(wr_skew_r);
      end
    end
  end

  a_finish_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycles_r < CYCLE_W'(RUN_CYCLES_MAX));

  a_write_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shd_we |-> !idle);

  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_start |=> !o_loop_start);

  a_done_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_done |-> !o_shd_we && idle);

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_done |-> $past(
      o_shd_we && o_shd_ch == CH_W'(NUM_CH - 1)
  ));

  a_snapshot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle && !o_loop_start |-> $stable(
      i_snap_s1
  ) && $stable(
      i_snap_s2
  ) && $stable(
      i_snap_cnt
  ));

  a_state_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle && !o_loop_start |-> $stable(
      i_state_off
  ) && $stable(
      i_state_gain
  ) && $stable(
      i_state_skew
  ));

  a_gain_mean_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_done && en_r[EN_GAIN] |->
                   2 * wr_gain_sum_r < NUM_CH && 2 * wr_gain_sum_r >= -NUM_CH);

  a_skew_mean_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_done && en_r[EN_SKEW] |->
                   2 * wr_skew_sum_r < NUM_CH && 2 * wr_skew_sum_r >= -NUM_CH);

  a_clamp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_valid_r[5] |-> magnitude(
      upd_x3_r[EN_OFF]
  ) <= OFF_LIM && magnitude(
      upd_x3_r[EN_GAIN]
  ) <= GAIN_LIM && magnitude(
      upd_x3_r[EN_SKEW]
  ) <= SKEW_LIM);

  a_offset_written_in_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shd_we && en_r[EN_OFF] |-> magnitude(
      x_t'(signed'(o_shd_off))
  ) <= OFF_LIM);

  a_divider_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);

  a_solve_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) solve_start |-> !solve_busy);

  a_solve_only_at_epochs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) solve_busy |-> epoch_r && !idle);

  a_committed_between_epochs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shd_we && !epoch_r |->
                   o_shd_gain == i_state_gain[o_shd_ch] && o_shd_skew == i_state_skew[o_shd_ch]);
`endif

endmodule
