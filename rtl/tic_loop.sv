module tic_loop
  import tic_pkg::*;
#(
    parameter  int NUM_CH = 8,
    parameter  int DATA_W = 12,
    localparam int CH_W   = $clog2(NUM_CH)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  loop_cfg_t                                      i_cfg,
    input  logic      [             2:0]                   i_loop_en,
    input  logic                                           i_verdict_valid,
    input  logic                                           i_eligible,
    input  logic      [      NUM_CH-1:0][       ACC_W-1:0] i_snap_s1,
    input  logic      [      NUM_CH-1:0][       ACC_W-1:0] i_snap_s2,
    input  logic      [      NUM_CH-1:0][       ACC_W-1:0] i_snap_x,
    input  logic      [  WORD_CNT_W-1:0]                   i_snap_cnt,
    input  logic      [      NUM_CH-1:0][ OFF_STATE_W-1:0] i_state_off,
    input  logic      [      NUM_CH-1:0][GAIN_STATE_W-1:0] i_state_gain,
    input  logic      [      NUM_CH-1:0][SKEW_STATE_W-1:0] i_state_skew,
    output logic                                           o_loop_start,
    output logic                                           o_loop_done,
    output logic                                           o_shd_we,
    output logic      [        CH_W-1:0]                   o_shd_ch,
    output logic      [ OFF_STATE_W-1:0]                   o_shd_off,
    output logic      [GAIN_STATE_W-1:0]                   o_shd_gain,
    output logic      [SKEW_STATE_W-1:0]                   o_shd_skew,
    output logic                                           o_converged,
    output logic      [             2:0]                   o_clamp_hit
);

  // arithmetic widths
  localparam int REC_W = 24;
  localparam int MUL_W = 26;
  localparam int PROD_W = 2 * MUL_W;
  localparam int MEAN_W = 25;
  localparam int NORM_W = 25;
  localparam int POW_W = 51;
  localparam int SUM_W = POW_W + CH_W;
  localparam int Q_W = 48;
  localparam int ERR_W = 27;
  localparam int VAL_W = 26;
  localparam int RUN_W = 30;
  localparam int RUN_SUM_W = RUN_W + CH_W;
  localparam int DEV_W = RUN_W + 1;
  localparam int OFF_STEP_W = 25;
  localparam int N_W = WORD_CNT_W + 2;
  localparam int EXP_W = 8;
  localparam int WIDE_W = 80;
  localparam int X_W = 32;
  localparam int GAIN_SUM_W = GAIN_STATE_W + CH_W;
  localparam int SKEW_SUM_W = SKEW_STATE_W + CH_W;
  localparam int CNT_W = 7;
  localparam int CONV_CNT_W = 8;
  localparam int CYCLE_W = 10;
  localparam int UPD_STAGES = 6;
  localparam int NUM_PAR = 3;

  // fixed shifts of the estimates
  localparam int MEAN_SHIFT = 23;
  localparam int GAIN_SHIFT = 19;
  localparam int SPACING_SHIFT = 24;
  localparam int POWER_BITS = 22;
  localparam int VAL_SHIFT = 25;
  localparam int OFF_SHIFT = 21;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic signed [X_W-1:0] x_t;

  // clamps in state units
  localparam x_t OFF_LIM = x_t'(OFF_CLAMP) <<< STATE_FRAC;
  localparam x_t GAIN_LIM = x_t'(GAIN_CLAMP) <<< STATE_FRAC;
  localparam x_t SKEW_LIM = x_t'(SKEW_CLAMP) <<< STATE_FRAC;

  typedef enum logic [4:0] {
    PH_IDLE,
    PH_START,
    PH_SCALARS,
    PH_SHIFTS,
    PH_RECIP_N,
    PH_MEANS,
    PH_STATS,
    PH_AVERAGE,
    PH_POWER_EXP,
    PH_POWER,
    PH_DIFF,
    PH_RECIP_P,
    PH_RECIP_D,
    PH_ESTIMATE,
    PH_WAIT_D,
    PH_RUNNING,
    PH_RUN_MEAN,
    PH_UPDATE,
    PH_MEAN_REMOVE,
    PH_WRITE,
    PH_FINISH
  } phase_e;

  typedef enum logic [3:0] {
    OP_MEAN,
    OP_POWER,
    OP_SQUARE,
    OP_CROSS,
    OP_NEIGHBOUR,
    OP_PROD_Q,
    OP_COV_P,
    OP_COV_H,
    OP_GAIN,
    OP_SPACING
  } op_e;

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

  // the leading one is forced so that a void or degenerate window still hands the divider a
  // legal denominator, and the quotient of such a window is never used
  function automatic logic [REC_W-1:0] normalise(input wide_t value, input exp_t lead);
    return REC_W'(shift_down(value, lead - exp_t'(REC_W - 1))) | (REC_W'(1) << (REC_W - 1));
  endfunction

  function automatic x_t magnitude(input x_t value);
    return value[X_W-1] ? -value : value;
  endfunction

  // sequencer
  phase_e                         phase_r;
  logic        [       CNT_W-1:0] count_r;
  logic        [        CH_W-1:0] est_ch_r;
  logic        [             1:0] est_sub_r;
  loop_cfg_t                      cfg_r;
  logic        [             2:0] en_r;
  logic                           idle;
  logic                           trigger;
  logic        [       CNT_W-1:0] phase_ops;
  logic                           issuing;
  logic                           pipe_empty;
  logic                           upd_empty;

  // window scalars
  logic        [         N_W-1:0] n_r;
  logic        [       ACC_W-2:0] w2_r;
  logic        [       ACC_W-2:0] s2_or;
  exp_t                           exp_diff;
  exp_t                           mean_exp;
  exp_t                           en_exp_r;
  exp_t                           l_exp_r;
  logic                           par_r;
  exp_t                           sa_r;
  exp_t                           sb_r;
  exp_t                           so_r;
  logic                           void_r;
  logic        [       REC_W-1:0] rn_r;
  logic signed [       SUM_W-1:0] pow_sum_r;
  logic signed [       SUM_W-1:0] cov_sum_r;
  logic signed [       POW_W-1:0] pbar_r;
  logic signed [       POW_W-1:0] cbar_r;
  exp_t                           sc_r;
  logic        [      NORM_W-1:0] pn_r;
  logic signed [      NORM_W-1:0] cn_r;
  logic signed [       MUL_W-1:0] dc_r;
  logic                           gain_zero_r;
  logic                           skew_zero_r;
  logic        [       REC_W-1:0] rp_r;
  logic        [         Q_W-1:0] q_r;
  logic                           q_new_r;
  exp_t                           ld_r;
  logic        [       REC_W-1:0] rd_r;
  logic                           rd_ready_r;
  logic signed [       RUN_W-1:0] run_acc_r;
  logic signed [   RUN_SUM_W-1:0] run_sum_r;
  logic signed [       RUN_W-1:0] run_mean_r;
  logic signed [  GAIN_SUM_W-1:0] gain_sum_r;
  logic signed [  SKEW_SUM_W-1:0] skew_sum_r;
  logic signed [GAIN_STATE_W-1:0] gain_mean_r;
  logic signed [SKEW_STATE_W-1:0] skew_mean_r;

  // per-channel results
  logic signed [      MEAN_W-1:0] mean_r          [    NUM_CH];
  logic signed [       POW_W-1:0] pow_r           [    NUM_CH];
  logic signed [       POW_W-1:0] cov_r           [    NUM_CH];
  logic signed [       ERR_W-1:0] gain_err_r      [    NUM_CH];
  logic signed [       RUN_W-1:0] run_r           [    NUM_CH];
  logic signed [ OFF_STATE_W-1:0] off_new_r       [    NUM_CH];
  logic signed [GAIN_STATE_W-1:0] gain_new_r      [    NUM_CH];
  logic signed [SKEW_STATE_W-1:0] skew_new_r      [    NUM_CH];

  // multiplier pipeline
  logic                           issue_valid;
  op_e                            issue_op;
  logic        [        CH_W-1:0] issue_ch;
  logic        [        CH_W-1:0] issue_next_ch;
  logic signed [       MUL_W-1:0] operand_a;
  logic signed [       MUL_W-1:0] operand_b;
  logic                           mul_valid_r;
  op_e                            mul_op_r;
  logic        [        CH_W-1:0] mul_ch_r;
  logic signed [       MUL_W-1:0] mul_a_r;
  logic signed [       MUL_W-1:0] mul_b_r;
  logic                           prod_valid_r;
  op_e                            prod_op_r;
  logic        [        CH_W-1:0] prod_ch_r;
  logic signed [      PROD_W-1:0] prod_r;
  wide_t                          product;
  logic                           post_valid_r;
  op_e                            post_op_r;
  logic        [        CH_W-1:0] post_ch_r;
  logic signed [       POW_W-1:0] post_r;
  logic signed [       POW_W-1:0] acc_r;
  logic                           sum_valid_r;

  // divider
  logic                           div_start;
  logic        [       REC_W-1:0] div_den;
  logic                           div_busy;
  logic                           div_done;
  logic        [       REC_W-1:0] div_quo;

  // update pipeline
  logic        [        CH_W-1:0] count_ch;
  logic        [  UPD_STAGES-1:0] upd_valid_r;
  logic        [        CH_W-1:0] upd_ch_r        [UPD_STAGES];
  logic signed [  OFF_STEP_W-1:0] upd_off_step_r  [         2];
  logic signed [       ERR_W-1:0] upd_gain_step_r [         2];
  logic signed [       DEV_W-1:0] upd_dev_r;
  logic signed [       DEV_W-1:0] upd_skew_step_r;
  x_t                             upd_x1_r        [   NUM_PAR];
  x_t                             upd_x1_hold_r   [   NUM_PAR];
  x_t                             upd_leak_r      [   NUM_PAR];
  x_t                             upd_x2_r        [   NUM_PAR];
  x_t                             upd_x3_r        [   NUM_PAR];
  logic        [     NUM_PAR-1:0] upd_hit_r;
  logic        [     NUM_PAR-1:0] hit_acc_r;
  x_t                             par_lim         [   NUM_PAR];

  // write stage
  logic                           wr_valid_r;
  logic        [        CH_W-1:0] wr_ch_r;
  logic signed [ OFF_STATE_W-1:0] wr_off_r;
  logic signed [GAIN_STATE_W-1:0] wr_gain_r;
  logic signed [SKEW_STATE_W-1:0] wr_skew_r;
  x_t                             wr_diff_r       [   NUM_PAR];
  x_t                             old_off;
  x_t                             old_gain;
  x_t                             old_skew;
  logic        [     NUM_PAR-1:0] par_quiet;
  logic                           quiet_now;
  logic                           quiet_acc_r;
  logic        [  CONV_CNT_W-1:0] conv_cnt_r;
  logic        [  CONV_CNT_W-1:0] conv_cnt_nxt;
  logic                           converged_r;
  logic        [     NUM_PAR-1:0] clamp_hit_r;
  logic                           done_r;

  assign par_lim[EN_OFF]  = OFF_LIM;
  assign par_lim[EN_GAIN] = GAIN_LIM;
  assign par_lim[EN_SKEW] = SKEW_LIM;

  // phase control
  assign idle    = phase_r == PH_IDLE;
  assign trigger = idle && i_verdict_valid && i_eligible;

  always_comb begin
    case (phase_r)
      PH_MEANS:    phase_ops = CNT_W'(NUM_CH);
      PH_STATS:    phase_ops = CNT_W'(4 * NUM_CH);
      PH_ESTIMATE: phase_ops = CNT_W'(3 * NUM_CH);
      PH_RUNNING:  phase_ops = CNT_W'(NUM_CH - 1);
      PH_UPDATE:   phase_ops = CNT_W'(NUM_CH);
      PH_WRITE:    phase_ops = CNT_W'(NUM_CH);
      PH_RECIP_P:  phase_ops = CNT_W'(NUM_CH);
      default:     phase_ops = '0;
    endcase
  end

  assign issuing    = count_r < phase_ops;
  assign pipe_empty = !(mul_valid_r || prod_valid_r || post_valid_r || sum_valid_r);
  assign upd_empty  = upd_valid_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_IDLE;
      count_r   <= '0;
      est_ch_r  <= '0;
      est_sub_r <= '0;
    end else begin
      if (issuing) begin
        count_r <= count_r + 1'b1;
      end
      if (phase_r == PH_ESTIMATE && issuing) begin
        if (est_sub_r == 2'd2) begin
          est_sub_r <= '0;
          est_ch_r  <= est_ch_r + 1'b1;
        end else begin
          est_sub_r <= est_sub_r + 1'b1;
        end
      end
      case (phase_r)
        PH_IDLE: begin
          if (trigger) begin
            phase_r <= PH_START;
          end
        end
        PH_START:     phase_r <= PH_SCALARS;
        PH_SCALARS:   phase_r <= PH_SHIFTS;
        PH_SHIFTS:    phase_r <= PH_RECIP_N;
        PH_RECIP_N: begin
          if (div_done) begin
            phase_r <= PH_MEANS;
            count_r <= '0;
          end
        end
        PH_MEANS: begin
          if (!issuing && pipe_empty) begin
            phase_r <= PH_STATS;
            count_r <= '0;
          end
        end
        PH_STATS: begin
          if (!issuing && pipe_empty) begin
            phase_r <= PH_AVERAGE;
          end
        end
        PH_AVERAGE:   phase_r <= PH_POWER_EXP;
        PH_POWER_EXP: phase_r <= PH_POWER;
        PH_POWER:     phase_r <= PH_DIFF;
        PH_DIFF: begin
          phase_r <= PH_RECIP_P;
          count_r <= '0;
        end
        PH_RECIP_P: begin
          if (div_done) begin
            phase_r <= PH_RECIP_D;
          end
        end
        PH_RECIP_D: begin
          phase_r   <= PH_ESTIMATE;
          count_r   <= '0;
          est_ch_r  <= '0;
          est_sub_r <= '0;
        end
        PH_ESTIMATE: begin
          if (!issuing && pipe_empty) begin
            phase_r <= PH_WAIT_D;
          end
        end
        PH_WAIT_D: begin
          if (rd_ready_r) begin
            phase_r <= PH_RUNNING;
            count_r <= '0;
          end
        end
        PH_RUNNING: begin
          if (!issuing && pipe_empty) begin
            phase_r <= PH_RUN_MEAN;
          end
        end
        PH_RUN_MEAN: begin
          phase_r <= PH_UPDATE;
          count_r <= '0;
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
        PH_FINISH:    phase_r <= PH_IDLE;
        default:      phase_r <= PH_IDLE;
      endcase
    end
  end

  // divider use
  always_comb begin
    div_start = 1'b0;
    div_den   = '0;
    case (phase_r)
      PH_SHIFTS: begin
        div_start = 1'b1;
        div_den   = normalise(wide_t'(n_r), en_exp_r);
      end
      PH_DIFF: begin
        div_start = 1'b1;
        div_den   = {pn_r[REC_W-2:0], 1'b0} | (REC_W'(1) << (REC_W - 1));
      end
      PH_RECIP_D: begin
        div_start = 1'b1;
        div_den   = normalise(wide_t'(q_r), ld_r);
      end
      default: ;
    endcase
  end

  tic_loop_recip #(
      .REC_W(REC_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_den  (div_den),
      .o_busy (div_busy),
      .o_done (div_done),
      .o_quo  (div_quo)
  );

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
        cfg_r <= i_cfg;
        en_r  <= i_loop_en;
        n_r   <= N_W'(i_snap_cnt) << (4 - CH_W);
        w2_r  <= s2_or;
      end
      PH_SCALARS: begin
        en_exp_r <= lead_one(wide_t'(n_r));
        l_exp_r  <= lead_one(wide_t'(w2_r));
        void_r   <= n_r == '0;
      end
      PH_SHIFTS: begin
        par_r <= exp_diff[0];
        sa_r  <= en_exp_r + mean_exp - exp_t'(REC_W - 1);
        sb_r  <= l_exp_r - exp_t'(REC_W - 1);
        so_r  <= exp_t'(OFF_SHIFT) + exp_t'(cfg_r.ko) - mean_exp - exp_t'(DATA_W);
      end
      PH_AVERAGE: begin
        pbar_r <= POW_W'(pow_sum_r >>> CH_W);
        cbar_r <= POW_W'(cov_sum_r >>> CH_W);
      end
      PH_POWER_EXP: begin
        sc_r        <= lead_one(wide_t'(pbar_r)) - exp_t'(POWER_BITS);
        gain_zero_r <= void_r || pbar_r <= 0;
      end
      PH_POWER: begin
        pn_r <= NORM_W'(shift_down(wide_t'(pbar_r), sc_r));
        cn_r <= NORM_W'(saturate(shift_down(wide_t'(cbar_r), sc_r), NORM_W));
      end
      PH_DIFF: begin
        dc_r <= MUL_W'(pn_r) - MUL_W'(cn_r);
      end
      PH_RECIP_D: begin
        skew_zero_r <= gain_zero_r || dc_r <= 0;
      end
      PH_RUN_MEAN: begin
        run_mean_r <= RUN_W'(round_down(wide_t'(run_sum_r), exp_t'(CH_W)));
      end
      PH_MEAN_REMOVE: begin
        gain_mean_r <= GAIN_STATE_W'(round_down(wide_t'(gain_sum_r), exp_t'(CH_W)));
        skew_mean_r <= SKEW_STATE_W'(round_down(wide_t'(skew_sum_r), exp_t'(CH_W)));
      end
      default: ;
    endcase
    if (q_new_r) begin
      ld_r <= lead_one(wide_t'(q_r));
    end
    if (div_done) begin
      case (phase_r)
        PH_RECIP_N: rn_r <= div_quo;
        PH_RECIP_P: rp_r <= div_quo;
        default:    rd_r <= div_quo;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_r <= 1'b0;
      q_new_r    <= 1'b0;
    end else begin
      q_new_r <= prod_valid_r && prod_op_r == OP_PROD_Q;
      if (phase_r == PH_RECIP_D) begin
        rd_ready_r <= 1'b0;
      end else if (div_done && phase_r != PH_RECIP_N && phase_r != PH_RECIP_P) begin
        rd_ready_r <= 1'b1;
      end
    end
  end

  // issue selection
  always_comb begin
    issue_valid = 1'b0;
    issue_op    = OP_MEAN;
    issue_ch    = count_r[CH_W-1:0];
    case (phase_r)
      PH_MEANS: begin
        issue_valid = issuing;
      end
      PH_STATS: begin
        issue_valid = issuing;
        issue_ch    = count_r[CH_W+1:2];
        case (count_r[1:0])
          2'd0:    issue_op = OP_POWER;
          2'd1:    issue_op = OP_SQUARE;
          2'd2:    issue_op = OP_CROSS;
          default: issue_op = OP_NEIGHBOUR;
        endcase
      end
      PH_RECIP_P: begin
        issue_valid = count_r == '0;
        issue_op    = OP_PROD_Q;
      end
      PH_ESTIMATE: begin
        issue_valid = issuing;
        issue_ch    = est_ch_r;
        case (est_sub_r)
          2'd0:    issue_op = OP_COV_P;
          2'd1:    issue_op = OP_COV_H;
          default: issue_op = OP_GAIN;
        endcase
      end
      PH_RUNNING: begin
        issue_valid = issuing;
        issue_op    = OP_SPACING;
      end
      default: ;
    endcase
  end

  // operand preparation
  assign issue_next_ch = issue_ch + 1'b1;

  always_comb begin
    logic signed [MUL_W-1:0] s1_shifted;
    logic signed [MUL_W-1:0] s2_shifted;
    logic signed [MUL_W-1:0] x_shifted;
    logic signed [MUL_W-1:0] pn_pair;
    wide_t                   s2_clipped;

    s2_clipped = i_snap_s2[issue_ch][ACC_W-1] ? '0 : wide_t'(signed'(i_snap_s2[issue_ch]));
    s1_shifted = MUL_W'(saturate(shift_down(wide_t'(signed'(i_snap_s1[issue_ch])), sa_r), MEAN_W));
    s2_shifted = MUL_W'(shift_down(s2_clipped, sb_r));
    x_shifted  = MUL_W'(saturate(shift_down(wide_t'(signed'(i_snap_x[issue_ch])), sb_r), MEAN_W));
    pn_pair    = MUL_W'(pow_r[issue_ch]) + MUL_W'(pow_r[issue_next_ch]);

    operand_a  = '0;
    operand_b  = '0;
    case (issue_op)
      OP_MEAN: begin
        operand_a = s1_shifted;
        operand_b = MUL_W'(rn_r);
      end
      OP_POWER: begin
        operand_a = s2_shifted;
        operand_b = MUL_W'(rn_r);
      end
      OP_SQUARE: begin
        operand_a = MUL_W'(mean_r[issue_ch]);
        operand_b = MUL_W'(mean_r[issue_ch]);
      end
      OP_CROSS: begin
        operand_a = x_shifted;
        operand_b = MUL_W'(rn_r);
      end
      OP_NEIGHBOUR: begin
        operand_a = MUL_W'(mean_r[issue_ch]);
        operand_b = MUL_W'(mean_r[issue_next_ch]);
      end
      OP_PROD_Q: begin
        operand_a = MUL_W'(pn_r);
        operand_b = dc_r;
      end
      OP_COV_P: begin
        operand_a = MUL_W'(cov_r[issue_ch]);
        operand_b = MUL_W'({pn_r, 1'b0});
      end
      OP_COV_H: begin
        operand_a = MUL_W'(cn_r);
        operand_b = pn_pair;
      end
      OP_GAIN: begin
        operand_a = MUL_W'(pow_r[issue_ch]) - MUL_W'(pn_r);
        operand_b = MUL_W'(rp_r);
      end
      OP_SPACING: begin
        operand_a = MUL_W'(cov_r[issue_ch]);
        operand_b = MUL_W'(rd_r);
      end
      default: ;
    endcase
  end

  // multiplier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r  <= 1'b0;
      prod_valid_r <= 1'b0;
      post_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      mul_valid_r  <= issue_valid;
      prod_valid_r <= mul_valid_r;
      post_valid_r <= prod_valid_r;
      sum_valid_r  <= post_valid_r && post_op_r == OP_SPACING;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_op_r  <= issue_op;
    mul_ch_r  <= issue_ch;
    mul_a_r   <= operand_a;
    mul_b_r   <= operand_b;
    prod_op_r <= mul_op_r;
    prod_ch_r <= mul_ch_r;
    prod_r    <= mul_a_r * mul_b_r;
  end

  // first post stage
  assign product = wide_t'(prod_r);

  always_ff @(posedge i_clk) begin
    post_op_r <= prod_op_r;
    post_ch_r <= prod_ch_r;
    if (prod_valid_r) begin
      case (prod_op_r)
        OP_MEAN: begin
          mean_r[prod_ch_r] <= void_r ? '0 :
              MEAN_W'(saturate(round_down(product, exp_t'(MEAN_SHIFT)), MEAN_W));
        end
        OP_POWER, OP_CROSS: begin
          acc_r <= POW_W'(product >>> par_r);
        end
        OP_SQUARE, OP_NEIGHBOUR, OP_COV_H: begin
          post_r <= POW_W'(wide_t'(acc_r) - product);
        end
        OP_PROD_Q: begin
          q_r <= product[Q_W-1:0];
        end
        OP_COV_P: begin
          acc_r <= POW_W'(product);
        end
        OP_GAIN: begin
          gain_err_r[prod_ch_r] <= gain_zero_r ? '0 :
              ERR_W'(saturate(round_down(product, exp_t'(GAIN_SHIFT)), ERR_W));
        end
        OP_SPACING: begin
          post_r <= skew_zero_r ? '0 : POW_W'(round_down(product, exp_t'(SPACING_SHIFT)));
        end
        default: ;
      endcase
    end
  end

  // second post stage
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_START) begin
      pow_sum_r <= '0;
      cov_sum_r <= '0;
    end else if (post_valid_r && post_op_r == OP_SQUARE) begin
      pow_r[post_ch_r] <= post_r;
      pow_sum_r        <= pow_sum_r + SUM_W'(post_r);
    end else if (post_valid_r && post_op_r == OP_NEIGHBOUR) begin
      cov_r[post_ch_r] <= post_r;
      cov_sum_r        <= cov_sum_r + SUM_W'(post_r);
    end else if (post_valid_r && post_op_r == OP_COV_H) begin
      cov_r[post_ch_r] <=
          POW_W'(saturate(shift_down(wide_t'(post_r), ld_r - exp_t'(VAL_SHIFT)), VAL_W));
    end else if (phase_r == PH_RECIP_P && issuing) begin
      // normalisation pass, beside the reciprocal of 2 Pn
      pow_r[count_r[CH_W-1:0]] <= POW_W'(saturate(
          shift_down(wide_t'(pow_r[count_r[CH_W-1:0]]), sc_r), NORM_W
      ));
      cov_r[count_r[CH_W-1:0]] <= POW_W'(saturate(
          shift_down(wide_t'(cov_r[count_r[CH_W-1:0]]), sc_r), NORM_W
      ));
    end
  end

  // running sum of spacing errors
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_WAIT_D) begin
      run_acc_r <= '0;
      run_sum_r <= '0;
      run_r[0]  <= '0;
    end else begin
      if (post_valid_r && post_op_r == OP_SPACING) begin
        run_acc_r             <= run_acc_r - RUN_W'(post_r);
        run_r[post_ch_r+1'b1] <= run_acc_r - RUN_W'(post_r);
      end
      if (sum_valid_r) begin
        run_sum_r <= run_sum_r + RUN_SUM_W'(run_acc_r);
      end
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

  assign count_ch = count_r[CH_W-1:0];

  always_ff @(posedge i_clk) begin
    // steps
    upd_ch_r[0] <= count_ch;
    upd_off_step_r[0] <= OFF_STEP_W'(saturate(
        round_down(wide_t'(mean_r[count_ch]), so_r), OFF_STEP_W
    ));
    upd_gain_step_r[0] <= ERR_W'(round_down(wide_t'(gain_err_r[count_ch]), exp_t'(cfg_r.kg)));
    upd_dev_r <= DEV_W'(run_r[count_ch]) - DEV_W'(run_mean_r);

    upd_ch_r[1] <= upd_ch_r[0];
    upd_off_step_r[1] <= upd_off_step_r[0];
    upd_gain_step_r[1] <= upd_gain_step_r[0];
    upd_skew_step_r <= DEV_W'(round_down(wide_t'(upd_dev_r), exp_t'(cfg_r.ks)));

    // new state before leakage
    upd_ch_r[2] <= upd_ch_r[1];
    upd_x1_r[EN_OFF] <= x_t'(signed'(i_state_off[upd_ch_r[1]])) + x_t'(upd_off_step_r[1]);
    upd_x1_r[EN_GAIN] <= x_t'(signed'(i_state_gain[upd_ch_r[1]])) - x_t'(upd_gain_step_r[1]);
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

  // convergence
  assign par_quiet[EN_OFF] = magnitude(wr_diff_r[EN_OFF]) < x_t'(cfg_r.conv_off);
  assign par_quiet[EN_GAIN] = magnitude(wr_diff_r[EN_GAIN]) < x_t'(cfg_r.conv_gain);
  assign par_quiet[EN_SKEW] = magnitude(wr_diff_r[EN_SKEW]) < x_t'(cfg_r.conv_skew);
  assign quiet_now = (par_quiet | ~en_r) == '1;

  always_comb begin
    conv_cnt_nxt = conv_cnt_r;
    if (!(quiet_acc_r && quiet_now)) begin
      conv_cnt_nxt = '0;
    end else if (conv_cnt_r != '1) begin
      conv_cnt_nxt = conv_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_acc_r <= 1'b0;
      conv_cnt_r  <= '0;
      converged_r <= 1'b0;
      clamp_hit_r <= '0;
      done_r      <= 1'b0;
    end else begin
      done_r      <= phase_r == PH_FINISH;
      clamp_hit_r <= '0;
      if (phase_r == PH_START) begin
        quiet_acc_r <= 1'b1;
      end else if (wr_valid_r && !quiet_now) begin
        quiet_acc_r <= 1'b0;
      end
      if (phase_r == PH_FINISH) begin
        conv_cnt_r  <= conv_cnt_nxt;
        converged_r <= quiet_acc_r && quiet_now && conv_cnt_nxt >= cfg_r.conv_windows;
        clamp_hit_r <= hit_acc_r;
      end
    end
  end

  assign o_loop_start = phase_r == PH_START;
  assign o_loop_done  = done_r;
  assign o_shd_we     = wr_valid_r;
  assign o_shd_ch     = wr_ch_r;
  assign o_shd_off    = wr_off_r;
  assign o_shd_gain   = wr_gain_r;
  assign o_shd_skew   = wr_skew_r;
  assign o_converged  = converged_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycles_r < CYCLE_W'(LOOP_CYCLES_MAX));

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
      i_snap_x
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

  a_normalised_before_divide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_RECIP_P && div_done |->
                   !issuing && pipe_empty && !q_new_r);
`endif

endmodule
