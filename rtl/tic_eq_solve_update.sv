module tic_eq_solve_update
  import tic_eq_pkg::*;
#(
    parameter  int NUM_CH    = 8,
    parameter  int EQ_SHAPES = 3,
    parameter  int EST_W     = 38,
    localparam int ORDERS    = EQ_SHAPES + 2,
    localparam int CH_W      = $clog2(NUM_CH),
    localparam int ORD_W     = 3
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic                                                         i_start,
    input  logic        [MAX_ORDERS-1:0]                                 i_order_en,
    input  logic        [MAX_ORDERS-1:0][           3:0]                 i_k_track,
    input  logic        [MAX_ORDERS-1:0][           3:0]                 i_k_cold,
    input  logic        [           3:0]                                 i_n_cold,
    input  logic        [           4:0]                                 i_kl,
    input  logic        [MAX_ORDERS-1:0][          15:0]                 i_conv_th,
    input  logic        [           3:0]                                 i_conv_epochs,
    input  logic                                                         i_cold_restart,
    input  logic        [    NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] i_state,
    input  logic                                                         i_est_valid,
    input  logic        [      CH_W-1:0]                                 i_est_ch,
    input  logic        [     ORD_W-1:0]                                 i_est_order,
    input  logic signed [     EST_W-1:0]                                 i_est,
    input  logic                                                         i_finish,
    output logic                                                         o_busy,
    output logic                                                         o_shd_we,
    output logic        [      CH_W-1:0]                                 o_shd_ch,
    output logic        [     ORD_W-1:0]                                 o_shd_order,
    output logic        [EQ_STATE_W-1:0]                                 o_shd_state,
    output logic                                                         o_commit,
    output logic        [MAX_ORDERS-1:0]                                 o_clamp,
    output logic                                                         o_converged
);

  localparam int VAL_W = EST_W + 2;
  localparam int SUM_W = EQ_STATE_W + CH_W;
  localparam int CNT_W = 4;
  localparam int DRAIN = 6;
  localparam int WRITES = NUM_CH * ORDERS;
  localparam int WR_W = $clog2(WRITES + 1);
  localparam int OI_W = $clog2(ORDERS);
  localparam int STAGES = 5;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DRAIN,
    ST_MEAN,
    ST_WRITE,
    ST_COMMIT
  } state_e;

  typedef logic signed [VAL_W-1:0] wide_t;
  typedef logic signed [EQ_STATE_W-1:0] state_t;

  function automatic wide_t half_of(input logic [4:0] shift);
    return shift == '0 ? '0 : wide_t'(1) <<< (shift - 1'b1);
  endfunction

  function automatic state_t limit_of(input logic [ORD_W-1:0] order);
    return state_t'(eq_coef_clamp(int'(order))) <<< EQ_STATE_FRAC;
  endfunction

  // settings of the run
  logic        [MAX_ORDERS-1:0]       order_en_r;
  logic        [MAX_ORDERS-1:0][ 3:0] step_r;
  logic        [           4:0]       kl_r;
  logic        [MAX_ORDERS-1:0][15:0] conv_th_r;
  logic        [           3:0]       conv_epochs_r;

  // counts
  logic        [     CNT_W-1:0]       updates_r;
  logic        [     CNT_W-1:0]       quiet_count_r;
  logic        [     CNT_W-1:0]       quiet_count_nxt;
  logic                               converged_r;

  // step, leakage and clamp pipeline
  logic        [    STAGES-1:0]       valid_r;
  logic        [      CH_W-1:0]       ch_r            [STAGES];
  logic        [     ORD_W-1:0]       order_r         [STAGES];
  logic signed [     EST_W-1:0]       est_in_r;
  wide_t                              est_r;
  wide_t                              x1_r;
  wide_t                              leak_r;
  wide_t                              x1_late_r;
  wide_t                              x2_r;
  wide_t                              committed;
  wide_t                              limit;
  state_t                             x3;
  state_t                             x3_r            [NUM_CH] [ORDERS];
  logic signed [     SUM_W-1:0]       sum_r           [ORDERS];
  state_t                             mean_r          [ORDERS];
  logic        [MAX_ORDERS-1:0]       clamp_r;

  // mean removal and writes
  state_e                             state_r;
  logic        [     CNT_W-1:0]       drain_r;
  logic        [      WR_W-1:0]       wr_count_r;
  logic        [      CH_W-1:0]       wr_ch_r;
  logic        [     ORD_W-1:0]       wr_order_r;
  logic signed [  EQ_STATE_W:0]       x4_full;
  state_t                             x4;
  logic                               x4_sat;
  logic                               x4_sat_r;
  logic                               shd_we_r;
  logic        [      CH_W-1:0]       shd_ch_r;
  logic        [     ORD_W-1:0]       shd_order_r;
  state_t                             shd_state_r;
  logic signed [  EQ_STATE_W:0]       diff;
  logic signed [  EQ_STATE_W:0]       threshold;
  logic                               quiet_r;
  logic                               commit_r;

  // settings and the step of each order, cold while the count is below N_COLD
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      order_en_r    <= i_order_en;
      kl_r          <= i_kl;
      conv_th_r     <= i_conv_th;
      conv_epochs_r <= i_conv_epochs;
      for (int p = 0; p < MAX_ORDERS; p++) begin
        step_r[p] <= updates_r < i_n_cold ? i_k_cold[p] : i_k_track[p];
      end
    end
  end

  // step
  assign committed = wide_t'($signed(i_state[ch_r[1]][order_r[1]]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_est_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ch_r[0]    <= i_est_ch;
    order_r[0] <= i_est_order;
    for (int s = 1; s < STAGES; s++) begin
      ch_r[s]    <= ch_r[s-1];
      order_r[s] <= order_r[s-1];
    end

    est_in_r  <= i_est;
    est_r     <= wide_t'(est_in_r) + half_of({1'b0, step_r[order_r[0]]});
    x1_r      <= committed - (est_r >>> step_r[order_r[1]]);

    // leakage
    leak_r    <= x1_r + half_of(kl_r);
    x1_late_r <= x1_r;
    x2_r      <= kl_r == '0 ? x1_late_r : x1_late_r - (leak_r >>> kl_r);
  end

  // clamp, store and sum over channels
  assign limit = wide_t'(limit_of(order_r[STAGES-1]));

  always_comb begin
    x3 = state_t'(x2_r);
    if (x2_r > limit) begin
      x3 = state_t'(limit);
    end else if (x2_r < -limit) begin
      x3 = state_t'(-limit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int p = 0; p < ORDERS; p++) begin
        sum_r[p] <= '0;
      end
      clamp_r <= '0;
    end else if (valid_r[STAGES-1] && order_en_r[order_r[STAGES-1]]) begin
      x3_r[ch_r[STAGES-1]][OI_W'(order_r[STAGES-1])] <= x3;
      sum_r[OI_W'(order_r[STAGES-1])] <= sum_r[OI_W'(order_r[STAGES-1])] + SUM_W'(x3);
      if (x2_r > limit || x2_r < -limit) begin
        clamp_r[order_r[STAGES-1]] <= 1'b1;
      end
    end else if (shd_we_r && x4_sat_r && order_en_r[shd_order_r]) begin
      clamp_r[shd_order_r] <= 1'b1;
    end
  end

  // sequence of the mean removal and the writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      drain_r    <= '0;
      wr_count_r <= '0;
      wr_ch_r    <= '0;
      wr_order_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_finish) begin
            state_r <= ST_DRAIN;
            drain_r <= '0;
          end
        end
        ST_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == CNT_W'(DRAIN - 1)) begin
            state_r <= ST_MEAN;
          end
        end
        ST_MEAN: begin
          state_r    <= ST_WRITE;
          wr_count_r <= '0;
          wr_ch_r    <= '0;
          wr_order_r <= '0;
        end
        ST_WRITE: begin
          wr_count_r <= wr_count_r + 1'b1;
          wr_ch_r    <= wr_ch_r + 1'b1;
          if (wr_ch_r == CH_W'(NUM_CH - 1)) begin
            wr_order_r <= wr_order_r + 1'b1;
          end
          if (wr_count_r == WR_W'(WRITES - 1)) begin
            state_r <= ST_COMMIT;
          end
        end
        ST_COMMIT: state_r <= ST_IDLE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // mean over channels, rounded
  always_ff @(posedge i_clk) begin
    if (state_r == ST_MEAN) begin
      for (int p = 0; p < ORDERS; p++) begin
        mean_r[p] <= state_t'((sum_r[p] + (SUM_W'(1) <<< (CH_W - 1))) >>> CH_W);
      end
    end
  end

  // new state, saturated to the field
  always_comb begin
    x4_full = (EQ_STATE_W + 1)'(x3_r[wr_ch_r][OI_W'(wr_order_r)]) -
        (EQ_STATE_W + 1)'(mean_r[OI_W'(wr_order_r)]);
    x4_sat = x4_full[EQ_STATE_W] != x4_full[EQ_STATE_W-1];
    x4 = x4_full[EQ_STATE_W-1:0];
    if (x4_sat) begin
      x4 = x4_full[EQ_STATE_W] ? {1'b1, {(EQ_STATE_W - 1) {1'b0}}} :
          {1'b0, {(EQ_STATE_W - 1) {1'b1}}};
    end
    if (!order_en_r[wr_order_r]) begin
      x4     = i_state[wr_ch_r][wr_order_r];
      x4_sat = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shd_we_r <= 1'b0;
      commit_r <= 1'b0;
    end else begin
      shd_we_r <= state_r == ST_WRITE;
      commit_r <= state_r == ST_COMMIT;
    end
  end

  always_ff @(posedge i_clk) begin
    shd_ch_r    <= wr_ch_r;
    shd_order_r <= wr_order_r;
    shd_state_r <= x4;
    x4_sat_r    <= x4_sat;
  end

  // quiet when every enabled order moved by less than its threshold
  assign diff = (EQ_STATE_W + 1)'(shd_state_r) - (EQ_STATE_W + 1)'($signed(
      i_state[shd_ch_r][shd_order_r]
  ));
  assign threshold = (EQ_STATE_W + 1)'($signed({1'b0, conv_th_r[shd_order_r]}));

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MEAN) begin
      quiet_r <= 1'b1;
    end else if (shd_we_r && order_en_r[shd_order_r]) begin
      if (diff >= threshold || -diff >= threshold) begin
        quiet_r <= 1'b0;
      end
    end
  end

  // counts and CONVERGED at the commit
  always_comb begin
    quiet_count_nxt = '0;
    if (quiet_r) begin
      quiet_count_nxt = quiet_count_r == '1 ? quiet_count_r : quiet_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      updates_r     <= '0;
      quiet_count_r <= '0;
      converged_r   <= 1'b0;
    end else begin
      if (commit_r) begin
        converged_r   <= quiet_r && quiet_count_nxt >= conv_epochs_r;
        quiet_count_r <= quiet_count_nxt;
        if (updates_r != '1) begin
          updates_r <= updates_r + 1'b1;
        end
      end
      if (i_cold_restart) begin
        updates_r     <= '0;
        quiet_count_r <= '0;
      end
    end
  end

  assign o_busy      = state_r != ST_IDLE || commit_r;
  assign o_shd_we    = shd_we_r;
  assign o_shd_ch    = shd_ch_r;
  assign o_shd_order = shd_order_r;
  assign o_shd_state = shd_state_r;
  assign o_commit    = commit_r;
  assign o_clamp     = commit_r ? clamp_r : '0;
  assign o_converged = converged_r;

`ifndef SYNTHESIS
  a_finish_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_finish |-> state_r == ST_IDLE);

  a_no_estimate_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ST_IDLE |-> !i_est_valid);

  a_estimate_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_est_valid |->
      32'(i_est_order) < ORDERS);

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shd_we_r |-> 32'(shd_order_r) < ORDERS);

  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |=> !commit_r);
`endif

endmodule
