module tic_est_ctrl_sums
  import tic_pkg::*;
#(
    parameter  int NUM_CH    = 8,
    localparam int MODES     = NUM_CH / 2,
    localparam int MODE_W    = $clog2(MODES),
    localparam int SUMS      = 7,
    localparam int SEL_W     = 3,
    localparam int BLK_SUM_W = 56,
    localparam int EXP_W     = 5
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_hold,
    input  logic [    MODES-1:0][SUMS-1:0][BLK_SUM_W-1:0] i_blk_sum,
    input  logic [    EXP_W-1:0]                          i_blk_exp,
    input  logic                                          i_fold,
    input  logic                                          i_verdict,
    input  logic                                          i_eligible,
    input  logic                                          i_epoch_clear,
    input  logic                                          i_restart,
    input  logic                                          i_rd_en,
    input  logic [   MODE_W-1:0]                          i_rd_mode,
    input  logic [    SEL_W-1:0]                          i_rd_sel,
    output logic [EST_SUM_W-1:0]                          o_rd_data,
    output logic                                          o_fold_busy,
    output logic                                          o_sat
);

  localparam int N = MODES * SUMS;
  localparam int IDX_W = $clog2(N);
  localparam int EXP_MAX = 18;

  // sh(x, 16 - 2E) is taken as (x << SHIFT_UP) >>> (SHIFT_UP + 16 - 2E), which is exact
  localparam int SHIFT_UP = 2 * EXP_MAX - 16;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = BLK_SUM_W + SHIFT_UP;

  // a shifted sum beyond 2^65 saturates whatever the window sum is
  localparam int CLAMP_W = EST_SUM_W + 2;
  localparam int ADD_W = CLAMP_W + 1;

  // block sum widths in the order ure, uim, vre, vim, s0, s1, s2
  localparam int HOLD_W[SUMS] = '{40, 40, 48, 48, 40, 48, 56};

  typedef logic signed [EST_SUM_W-1:0] sum_t;
  typedef logic signed [BLK_SUM_W-1:0] blk_t;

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
  blk_t               held    [N];
  logic [SHIFT_W-1:0] shift_r;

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
    end
  end

  // fold sequence, one sum per cycle
  logic             fold_busy_r;
  logic [IDX_W-1:0] fold_idx_r;
  logic             fold_last;

  assign fold_last = fold_busy_r & (fold_idx_r == IDX_W'(N - 1));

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
  logic             sel_valid_r;
  logic [IDX_W-1:0] sel_idx_r;
  blk_t             sel_blk_r;

  always_ff @(posedge i_clk) begin
    sel_idx_r <= fold_idx_r;
    sel_blk_r <= held[fold_idx_r];
  end

  // scale
  logic                      scale_valid_r;
  logic        [  IDX_W-1:0] scale_idx_r;
  logic signed [CLAMP_W-1:0] scale_r;
  sum_t                      scale_acc_r;
  sum_t                      win_r         [N];

  logic signed [ WIDE_W-1:0] wide;

  assign wide = $signed({sel_blk_r, SHIFT_UP'(0)}) >>> shift_r;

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
  sum_t         epoch_r     [N];
  logic [N-1:0] verdict_sat;
  sum_t         epoch_fold  [N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic [EST_SUM_W:0] folded;
      sum_t base;
      base           = i_epoch_clear ? '0 : epoch_r[i];
      folded         = sat_sum(ADD_W'(base) + ADD_W'(win_r[i]));
      epoch_fold[i]  = i_eligible ? folded[EST_SUM_W-1:0] : base;
      verdict_sat[i] = i_eligible & folded[EST_SUM_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int i = 0; i < N; i++) begin
        win_r[i]   <= '0;
        epoch_r[i] <= '0;
      end
    end else if (i_verdict) begin
      for (int i = 0; i < N; i++) begin
        win_r[i]   <= '0;
        epoch_r[i] <= epoch_fold[i];
      end
    end else if (scale_valid_r) begin
      win_r[scale_idx_r] <= step[EST_SUM_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat <= 1'b0;
    end else begin
      o_sat <= (i_verdict & |verdict_sat) | (scale_valid_r & step[EST_SUM_W] & !i_restart);
    end
  end

  // read port of the loop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_data <= '0;
    end else if (i_rd_en) begin
      o_rd_data <= epoch_r[int'(i_rd_mode)*SUMS+int'(i_rd_sel)];
    end
  end

  assign o_fold_busy = fold_busy_r | sel_valid_r | scale_valid_r;

`ifndef SYNTHESIS
  logic [        N-1:0][EST_SUM_W-1:0] epoch_packed;
  logic [EST_SUM_W-1:0]                rd_expect;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      epoch_packed[i] = epoch_r[i];
    end
    rd_expect = '0;
    for (int i = 0; i < N; i++) begin
      if (i == int'(i_rd_mode) * SUMS + int'(i_rd_sel)) begin
        rd_expect = epoch_r[i];
      end
    end
  end

  a_exp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> int'(i_blk_exp) <= EXP_MAX);

  a_epoch_only_at_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_verdict && !i_restart |=> $stable(
      epoch_packed
  ));

  a_no_verdict_in_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict |-> !o_fold_busy);

  a_fold_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fold |-> !o_fold_busy && !i_hold);

  a_sel_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> int'(i_rd_sel) < SUMS);

  // the read port answers every read in the next cycle with the sum it addressed
  a_read_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |=> o_rd_data == $past(
      rd_expect
  ));
`endif

endmodule
