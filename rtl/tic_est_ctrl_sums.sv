module tic_est_ctrl_sums
  import tic_pkg::*;
#(
    parameter  int NUM_CH    = 8,
    localparam int MODES     = NUM_CH / 2,
    localparam int MODE_W    = $clog2(MODES),
    localparam int SUMS      = 7,
    localparam int BLK_SUM_W = 56,
    localparam int EXP_W     = 5
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_hold,
    input  logic          [    MODES-1:0][SUMS-1:0][BLK_SUM_W-1:0] i_blk_sum,
    input  logic          [    EXP_W-1:0]                          i_blk_exp,
    input  est_beat_blk_t                                          i_blk_beat,
    input  logic                                                   i_fold,
    input  logic                                                   i_verdict,
    input  logic                                                   i_eligible,
    input  logic                                                   i_epoch_end,
    input  logic                                                   i_epoch_clear,
    input  logic                                                   i_restart,
    input  logic                                                   i_rd_en,
    input  logic          [   MODE_W-1:0]                          i_rd_mode,
    input  est_sum_e                                               i_rd_sel,
    output logic          [EST_SUM_W-1:0]                          o_rd_data,
    output logic                                                   o_fold_busy,
    output logic                                                   o_sat
);

  localparam int N = MODES * SUMS;
  localparam int BEAT_SUMS = 6;
  localparam int TOTAL = N + BEAT_SUMS;
  localparam int IDX_W = $clog2(TOTAL);
  localparam int EXP_MAX = 18;
  localparam int COUNT_W = EST_BEAT_N_W;

  // sh(x, k) is taken as (x << SHIFT_UP) >>> (SHIFT_UP + k), which is exact for k down to -20
  localparam int SHIFT_UP = 2 * EXP_MAX - 16;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = BLK_SUM_W + SHIFT_UP;

  // a shifted sum beyond 2^65 saturates whatever the window sum is
  localparam int CLAMP_W = EST_SUM_W + 2;
  localparam int ADD_W = CLAMP_W + 1;

  // block sum widths in the order ure, uim, vre, vim, s0, s1, s2
  localparam int HOLD_W[SUMS] = '{40, 40, 48, 48, 40, 48, 56};

  // beat sums follow the block sums in the order pre, pim, q, tre, tim, tq
  localparam int BEAT_PRE = N;
  localparam int BEAT_TRE = N + 3;
  localparam int BEAT_TQ = N + 5;

  typedef logic signed [EST_SUM_W-1:0] sum_t;
  typedef logic signed [BLK_SUM_W-1:0] blk_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam sum_t SUM_MAX = {1'b0, {(EST_SUM_W - 1) {1'b1}}};
  localparam sum_t SUM_MIN = {1'b1, {(EST_SUM_W - 1) {1'b0}}};
  localparam logic signed [WIDE_W-1:0] WIDE_MAX = (WIDE_W'(1) <<< (CLAMP_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] WIDE_MIN = -(WIDE_W'(1) <<< (CLAMP_W - 1));

  function automatic logic [EST_SUM_W:0] sat_sum(input logic signed [ADD_W-1:0] x);
    if (x > ADD_W'(SUM_MAX)) begin
      return {1'b1, SUM_MAX};
    end
    if (x < ADD_W'(SUM_MIN)) begin
      return {1'b1, SUM_MIN};
    end
    return {1'b0, x[EST_SUM_W-1:0]};
  endfunction

  // held block, from the pass that just ended until the next one ends
  blk_t               held    [TOTAL];
  logic [SHIFT_W-1:0] shift_r;
  logic [  EXP_W-1:0] exp_r;

  for (genvar m = 0; m < MODES; m++) begin : g_mode
    for (genvar s = 0; s < SUMS; s++) begin : g_sum
      logic signed [HOLD_W[s]-1:0] hold_r;

      always_ff @(posedge i_clk) begin
        if (i_hold) begin
          hold_r <= i_blk_sum[m][s][HOLD_W[s]-1:0];
        end
      end

      assign held[m*SUMS+s] = BLK_SUM_W'(hold_r);

`ifndef SYNTHESIS
      // the block sum fits its own width
      a_hold_fits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hold |-> i_blk_sum[m][s] == BLK_SUM_W'($signed(
          i_blk_sum[m][s][HOLD_W[s]-1:0]
      )));
`endif
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hold) begin
      shift_r <= SHIFT_W'(SHIFT_UP + 16) - SHIFT_W'({i_blk_exp, 1'b0});
      exp_r   <= i_blk_exp;
    end
  end

  // held beat values
  logic                            beat_valid_r;
  logic signed [ EST_BEAT_P_W-1:0] pre_r;
  logic signed [ EST_BEAT_P_W-1:0] pim_r;
  logic        [ EST_BEAT_Q_W-1:0] q_r;
  logic signed [ EST_BEAT_T_W-1:0] tre_r;
  logic signed [ EST_BEAT_T_W-1:0] tim_r;
  logic        [EST_BEAT_TQ_W-1:0] tq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (i_hold) begin
      beat_valid_r <= i_blk_beat.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hold) begin
      pre_r <= i_blk_beat.p_re;
      pim_r <= i_blk_beat.p_im;
      q_r   <= i_blk_beat.q;
      tre_r <= i_blk_beat.t_re;
      tim_r <= i_blk_beat.t_im;
      tq_r  <= i_blk_beat.t_q;
    end
  end

  assign held[BEAT_PRE]   = BLK_SUM_W'(pre_r);
  assign held[BEAT_PRE+1] = BLK_SUM_W'(pim_r);
  assign held[BEAT_PRE+2] = BLK_SUM_W'(q_r);
  assign held[BEAT_TRE]   = BLK_SUM_W'(tre_r);
  assign held[BEAT_TRE+1] = BLK_SUM_W'(tim_r);
  assign held[BEAT_TQ]    = BLK_SUM_W'(tq_r);

  // reference exponent of the beat sums, and the block's exponent against it
  logic                      ref_valid_r;
  logic        [  EXP_W-1:0] ref_exp_r;
  logic signed [    EXP_W:0] exp_diff;
  logic                      beat_take;
  logic                      beat_take_r;
  logic        [SHIFT_W-1:0] square_shift_r;
  logic        [SHIFT_W-1:0] quad_shift_r;

  assign exp_diff = ref_valid_r ? $signed({1'b0, exp_r}) - $signed({1'b0, ref_exp_r}) : '0;
  assign beat_take = beat_valid_r && exp_diff >= -(EXP_W + 1)'(EST_BEAT_EXP_MAX)
      && exp_diff <= (EXP_W + 1)'(EST_BEAT_EXP_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      ref_valid_r <= 1'b0;
      ref_exp_r   <= '0;
    end else if (i_verdict && i_epoch_end) begin
      ref_valid_r <= 1'b0;
    end else if (i_fold && beat_valid_r && !ref_valid_r) begin
      ref_valid_r <= 1'b1;
      ref_exp_r   <= exp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_take_r <= 1'b0;
    end else if (i_fold) begin
      beat_take_r <= beat_take;
    end
  end

  // sh(x, -2 dE) and sh(x, -4 dE), so a block above Er moves up
  always_ff @(posedge i_clk) begin
    if (i_fold) begin
      square_shift_r <= SHIFT_W'(SHIFT_UP) - SHIFT_W'({exp_diff, 1'b0});
      quad_shift_r   <= SHIFT_W'(SHIFT_UP) - SHIFT_W'({exp_diff, 2'b0});
    end
  end

  // fold sequence, one sum per cycle, the beat sums last when the block adds to them
  logic             fold_busy_r;
  logic [IDX_W-1:0] fold_idx_r;
  logic [IDX_W-1:0] fold_end;
  logic             fold_last;

  assign fold_end  = beat_take_r ? IDX_W'(TOTAL - 1) : IDX_W'(N - 1);
  assign fold_last = fold_busy_r & (fold_idx_r == fold_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      fold_busy_r <= 1'b0;
      fold_idx_r  <= '0;
    end else if (i_fold) begin
      fold_busy_r <= 1'b1;
      fold_idx_r  <= '0;
    end else if (fold_busy_r) begin
      fold_busy_r <= !fold_last;
      fold_idx_r  <= fold_idx_r + 1'b1;
    end
  end

  // select
  logic               sel_valid_r;
  logic [  IDX_W-1:0] sel_idx_r;
  blk_t               sel_blk_r;
  logic [SHIFT_W-1:0] sel_shift_r;

  always_ff @(posedge i_clk) begin
    sel_idx_r <= fold_idx_r;
    sel_blk_r <= held[fold_idx_r];
    if (int'(fold_idx_r) < BEAT_PRE) begin
      sel_shift_r <= shift_r;
    end else if (int'(fold_idx_r) < BEAT_TRE) begin
      sel_shift_r <= square_shift_r;
    end else begin
      sel_shift_r <= quad_shift_r;
    end
  end

  // scale
  logic                      scale_valid_r;
  logic        [  IDX_W-1:0] scale_idx_r;
  logic signed [CLAMP_W-1:0] scale_r;
  sum_t                      scale_acc_r;
  sum_t                      win_r         [TOTAL];

  logic signed [ WIDE_W-1:0] wide;

  assign wide = $signed({sel_blk_r, SHIFT_UP'(0)}) >>> sel_shift_r;

  always_ff @(posedge i_clk) begin
    if (wide > WIDE_MAX) begin
      scale_r <= WIDE_MAX[CLAMP_W-1:0];
    end else if (wide < WIDE_MIN) begin
      scale_r <= WIDE_MIN[CLAMP_W-1:0];
    end else begin
      scale_r <= wide[CLAMP_W-1:0];
    end
    scale_idx_r <= sel_idx_r;
    scale_acc_r <= win_r[sel_idx_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      sel_valid_r   <= 1'b0;
      scale_valid_r <= 1'b0;
    end else begin
      sel_valid_r   <= fold_busy_r;
      scale_valid_r <= sel_valid_r;
    end
  end

  // add and saturate into the window sums
  logic [EST_SUM_W:0] step;

  assign step = sat_sum(ADD_W'(scale_acc_r) + ADD_W'(scale_r));

  // window and epoch sums
  sum_t             epoch_r     [TOTAL];
  logic [TOTAL-1:0] verdict_sat;
  sum_t             epoch_fold  [TOTAL];

  // the fold is formed in the verdict cycle alone, which keeps the other cycles cheap in
  // simulation, and the gate is redundant in hardware behind the verdict enable
  always_comb begin
    for (int i = 0; i < TOTAL; i++) begin
      logic [EST_SUM_W:0] folded;
      sum_t base;
      base   = i_epoch_clear ? '0 : epoch_r[i];
      folded = '0;
      if (i_verdict) begin
        folded = sat_sum(ADD_W'(base) + ADD_W'(win_r[i]));
      end
      epoch_fold[i]  = i_eligible ? folded[EST_SUM_W-1:0] : base;
      verdict_sat[i] = i_eligible & folded[EST_SUM_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int i = 0; i < TOTAL; i++) begin
        win_r[i]   <= '0;
        epoch_r[i] <= '0;
      end
    end else if (i_verdict) begin
      for (int i = 0; i < TOTAL; i++) begin
        win_r[i]   <= '0;
        epoch_r[i] <= epoch_fold[i];
      end
    end else if (scale_valid_r) begin
      win_r[scale_idx_r] <= step[EST_SUM_W-1:0];
    end
  end

  // beat block counts, saturating
  count_t             beat_win_count_r;
  count_t             beat_epoch_count_r;
  count_t             beat_count_base;
  logic   [COUNT_W:0] beat_count_after;

  assign beat_count_base  = i_epoch_clear ? '0 : beat_epoch_count_r;
  assign beat_count_after = {1'b0, beat_count_base} + {1'b0, beat_win_count_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      beat_win_count_r   <= '0;
      beat_epoch_count_r <= '0;
    end else if (i_verdict) begin
      beat_win_count_r <= '0;
      if (!i_eligible) begin
        beat_epoch_count_r <= beat_count_base;
      end else if (beat_count_after[COUNT_W]) begin
        beat_epoch_count_r <= '1;
      end else begin
        beat_epoch_count_r <= beat_count_after[COUNT_W-1:0];
      end
    end else if (i_fold && beat_take && beat_win_count_r != '1) begin
      beat_win_count_r <= beat_win_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat <= 1'b0;
    end else begin
      o_sat <= (i_verdict & |verdict_sat) | (scale_valid_r & step[EST_SUM_W] & !i_restart);
    end
  end

  // read port of the loop, the beat sums and count whatever the mode
  sum_t rd_value;

  always_comb begin
    if (i_rd_sel <= SUM_S2) begin
      rd_value = epoch_r[int'(i_rd_mode)*SUMS+int'(i_rd_sel)];
    end else if (i_rd_sel <= SUM_BTIM) begin
      rd_value = epoch_r[N+int'(i_rd_sel)-int'(SUM_BPRE)];
    end else if (i_rd_sel == SUM_BN) begin
      rd_value = EST_SUM_W'(beat_epoch_count_r);
    end else if (i_rd_sel == SUM_BTQ) begin
      rd_value = epoch_r[BEAT_TQ];
    end else begin
      rd_value = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_data <= '0;
    end else if (i_rd_en) begin
      o_rd_data <= rd_value;
    end
  end

  assign o_fold_busy = fold_busy_r | sel_valid_r | scale_valid_r;

`ifndef SYNTHESIS
  localparam est_sum_e BEAT_SEL[BEAT_SUMS] = '{
      SUM_BPRE,
      SUM_BPIM,
      SUM_BQ,
      SUM_BTRE,
      SUM_BTIM,
      SUM_BTQ
  };

  logic [    TOTAL-1:0][EST_SUM_W-1:0] epoch_packed;
  logic [EST_SUM_W-1:0]                rd_expect;

  always_comb begin
    for (int i = 0; i < TOTAL; i++) begin
      epoch_packed[i] = epoch_r[i];
    end
    rd_expect = '0;
    for (int m = 0; m < MODES; m++) begin
      for (int s = 0; s < SUMS; s++) begin
        if (m == int'(i_rd_mode) && s == int'(i_rd_sel)) begin
          rd_expect = epoch_r[m*SUMS+s];
        end
      end
    end
    for (int b = 0; b < BEAT_SUMS; b++) begin
      if (i_rd_sel == BEAT_SEL[b]) begin
        rd_expect = epoch_r[N+b];
      end
    end
    if (i_rd_sel == SUM_BN) begin
      rd_expect = EST_SUM_W'(beat_epoch_count_r);
    end
  end

  a_exp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> int'(i_blk_exp) <= EXP_MAX);

  a_epoch_only_at_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_verdict && !i_restart |=> $stable(
      epoch_packed
  ) && $stable(
      beat_epoch_count_r
  ));

  a_no_verdict_in_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict |-> !o_fold_busy);

  a_fold_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fold |-> !o_fold_busy && !i_hold);

  // the next block's values arrive only after the fold has read the held ones
  a_hold_after_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_fold_busy);

  a_epoch_end_at_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_end |-> i_verdict);

  a_sel_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_rd_sel <= SUM_BTQ);

  // the read port answers every read in the next cycle with the sum it addressed
  a_read_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |=> o_rd_data == $past(
      rd_expect
  ));
`endif

endmodule
