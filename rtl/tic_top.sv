module tic_top
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int DATA_W = 12,
    parameter int DIFF_TAPS = 15
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic [     LANES-1:0][DATA_W-1:0] i_data,
    input  logic [     LANES-1:0]             i_ovr,
    output logic                              o_valid,
    output logic [     LANES-1:0][ OUT_W-1:0] o_data,
    output logic [     LANES-1:0]             o_ovr,
    input  logic                              i_psel,
    input  logic                              i_penable,
    input  logic                              i_pwrite,
    input  logic [APB_ADDR_W-1:0]             i_paddr,
    input  logic [          31:0]             i_pwdata,
    input  logic [           3:0]             i_pstrb,
    input  logic [           2:0]             i_pprot,
    output logic [          31:0]             o_prdata,
    output logic                              o_pready,
    output logic                              o_pslverr,
    output logic                              o_irq
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam int MODES = NUM_CH / 2;
  localparam int MODE_W = MODES > 1 ? $clog2(MODES) : 1;

  // elaboration checks
  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end
  if (DATA_W < 10 || DATA_W > 14) begin : g_bad_data_w
    $error("DATA_W must be 10 to 14");
  end
  if (DIFF_TAPS < 7 || DIFF_TAPS > 23 || DIFF_TAPS % 2 != 1) begin : g_bad_diff_taps
    $error("DIFF_TAPS must be odd, 7 to 23");
  end

  // configuration
  mode_e                                              mode;
  logic          [             2:0]                   loop_en;
  logic          [  WIN_LOG2_W-1:0]                   win_log2_cfg;
  logic                                               apply_req;
  logic          [      NUM_CH-1:0][       OFF_W-1:0] fg_off;
  logic          [      NUM_CH-1:0][      GAIN_W-1:0] fg_gain;
  logic          [      NUM_CH-1:0][      SKEW_W-1:0] fg_skew;
  loop_cfg_t                                          loop_cfg;
  qual_cfg_t                                          qual_cfg;

  // coefficient banks
  word_tag_t                                          head_tag;
  logic          [  WIN_LOG2_W-1:0]                   win_log2_cur;
  logic          [      NUM_CH-1:0][       OFF_W-1:0] act_off;
  logic          [      NUM_CH-1:0][      GAIN_W-1:0] act_gain;
  logic          [      NUM_CH-1:0][      SKEW_W-1:0] act_skew;
  logic          [      NUM_CH-1:0][ OFF_STATE_W-1:0] state_off;
  logic          [      NUM_CH-1:0][GAIN_STATE_W-1:0] state_gain;
  logic          [      NUM_CH-1:0][SKEW_STATE_W-1:0] state_skew;
  logic          [            31:0]                   epoch;
  logic                                               apply_pending;
  logic                                               result_pending;

  // datapath
  logic          [       LANES-1:0][         Z_W-1:0] z;
  logic          [       LANES-1:0]                   z_sat;
  logic          [       LANES-1:0]                   z_ovr;
  word_tag_t                                          z_tag;
  logic          [      NUM_CH-1:0]                   ovr_ch;
  logic          [       LANES-1:0][       OUT_W-1:0] y;
  logic          [       LANES-1:0]                   y_ovr;
  word_tag_t                                          y_tag;
  logic          [      NUM_CH-1:0]                   sat_ch;

  // statistics and qualifier
  logic          [       LANES-1:0][         S_W-1:0] q_s;
  logic          [       LANES-1:0]                   q_ovr;
  word_tag_t                                          q_tag;
  logic                                               accept;
  logic                                               gate_invalid;
  logic                                               quiet;
  logic                                               blk_done;
  logic          [      NUM_CH-1:0][    BLK_S1_W-1:0] blk_s1;
  logic          [      NUM_CH-1:0][    BLK_S1_W-1:0] blk_alt;
  logic          [      NUM_CH-1:0][    BLK_S2_W-1:0] blk_s2;
  logic          [      NUM_CH-1:0][    BLK_S2_W-1:0] blk_x;
  logic          [   BLK_CNT_W-1:0]                   blk_cnt;
  logic                                               blk_ovr;
  logic                                               blk_verdict_valid;
  logic                                               blk_pass;
  logic                                               snap_valid;
  logic          [      NUM_CH-1:0][       ACC_W-1:0] snap_s1;
  logic          [      NUM_CH-1:0][       ACC_W-1:0] snap_alt;
  logic          [      NUM_CH-1:0][       ACC_W-1:0] snap_s2;
  logic          [      NUM_CH-1:0][       ACC_W-1:0] snap_x;
  logic          [  WORD_CNT_W-1:0]                   snap_cnt;
  logic          [  WORD_CNT_W-1:0]                   snap_gated;
  logic          [  WIN_LOG2_W-1:0]                   snap_win_log2;
  logic                                               snap_sat;
  logic                                               snap_bypass;
  logic                                               snap_apply;
  logic                                               snap_tracking;
  logic          [            31:0]                   win_count;
  logic                                               acc_sat;
  logic                                               verdict_valid;
  logic                                               eligible;
  logic          [        WR_W-1:0]                   win_reasons;
  logic          [        BR_W-1:0]                   win_blk_reasons;
  logic                                               freeze;

  // loops
  logic                                               loop_start;
  logic                                               loop_done;
  logic                                               shd_we;
  logic          [        CH_W-1:0]                   shd_ch;
  logic          [ OFF_STATE_W-1:0]                   shd_off;
  logic          [GAIN_STATE_W-1:0]                   shd_gain;
  logic          [SKEW_STATE_W-1:0]                   shd_skew;
  logic                                               converged;
  logic          [             2:0]                   clamp_hit;
  logic                                               gs_update;
  logic                                               cold;
  logic                                               cold_restart;

  // spectral estimator
  est_cfg_t                                           est_cfg;
  est_loop_cfg_t                                      est_loop_cfg;
  logic          [ EST_EPOCH_W-1:0]                   est_epoch;
  logic          [  EST_USED_W-1:0]                   est_used;
  logic          [  EST_DROP_W-1:0]                   est_drop;
  logic          [       MODES-1:0]                   est_held;
  logic                                               est_sat;
  logic                                               epoch_end;
  logic                                               sum_rd;
  logic          [      MODE_W-1:0]                   sum_mode;
  est_sum_e                                           sum_sel;
  logic          [   EST_SUM_W-1:0]                   sum_data;
  est_beat_ctx_t                                      beat_ctx;

  tic_coef #(
      .NUM_CH(NUM_CH)
  ) u_coef (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (i_valid),
      .i_mode          (mode),
      .i_loop_en       (loop_en),
      .i_win_log2      (win_log2_cfg),
      .i_apply         (apply_req),
      .i_fg_off        (fg_off),
      .i_fg_gain       (fg_gain),
      .i_fg_skew       (fg_skew),
      .i_loop_start    (loop_start),
      .i_loop_done     (loop_done),
      .i_loop_restart  (gs_update),
      .i_shd_we        (shd_we),
      .i_shd_ch        (shd_ch),
      .i_shd_off       (shd_off),
      .i_shd_gain      (shd_gain),
      .i_shd_skew      (shd_skew),
      .o_tag           (head_tag),
      .o_win_log2      (win_log2_cur),
      .o_act_off       (act_off),
      .o_act_gain      (act_gain),
      .o_act_skew      (act_skew),
      .o_state_off     (state_off),
      .o_state_gain    (state_gain),
      .o_state_skew    (state_skew),
      .o_epoch         (epoch),
      .o_apply_pending (apply_pending),
      .o_result_pending(result_pending)
  );

  tic_ingest #(
      .NUM_CH(NUM_CH),
      .DATA_W(DATA_W)
  ) u_ingest (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_data    (i_data),
      .i_ovr     (i_ovr),
      .i_tag     (head_tag),
      .i_act_off (act_off),
      .i_act_gain(act_gain),
      .o_z       (z),
      .o_zsat    (z_sat),
      .o_ovr     (z_ovr),
      .o_tag     (z_tag),
      .o_ovr_ch  (ovr_ch)
  );

  tic_diff #(
      .NUM_CH   (NUM_CH),
      .DIFF_TAPS(DIFF_TAPS)
  ) u_diff (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_z       (z),
      .i_zsat    (z_sat),
      .i_ovr     (z_ovr),
      .i_tag     (z_tag),
      .i_act_skew(act_skew),
      .o_data    (y),
      .o_ovr     (y_ovr),
      .o_tag     (y_tag),
      .o_sat_ch  (sat_ch)
  );

  // stream outputs, held low while in reset
  assign o_valid = y_tag.valid & i_rst_n;
  assign o_data  = y;
  assign o_ovr   = y_ovr & {LANES{i_rst_n}};

  tic_qual #(
      .NUM_CH(NUM_CH)
  ) u_qual (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (qual_cfg),
      .i_data             (y),
      .i_tag              (y_tag),
      .i_ovr              (y_ovr),
      .o_s                (q_s),
      .o_tag              (q_tag),
      .o_ovr              (q_ovr),
      .o_accept           (accept),
      .o_gate_invalid     (gate_invalid),
      .o_quiet            (quiet),
      .i_blk_done         (blk_done),
      .i_blk_s1           (blk_s1),
      .i_blk_alt          (blk_alt),
      .i_blk_s2           (blk_s2),
      .i_blk_x            (blk_x),
      .i_blk_cnt          (blk_cnt),
      .i_blk_ovr          (blk_ovr),
      .o_blk_verdict_valid(blk_verdict_valid),
      .o_blk_pass         (blk_pass),
      .i_snap_valid       (snap_valid),
      .i_snap_cnt         (snap_cnt),
      .i_snap_gated       (snap_gated),
      .i_snap_win_log2    (snap_win_log2),
      .i_snap_sat         (snap_sat),
      .i_snap_bypass      (snap_bypass),
      .i_snap_apply       (snap_apply),
      .i_snap_tracking    (snap_tracking),
      .o_verdict_valid    (verdict_valid),
      .o_eligible         (eligible),
      .o_win_reasons      (win_reasons),
      .o_win_blk_reasons  (win_blk_reasons),
      .o_freeze           (freeze)
  );

  tic_stats #(
      .NUM_CH(NUM_CH)
  ) u_stats (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s                (q_s),
      .i_tag              (q_tag),
      .i_win_log2         (win_log2_cur),
      .i_accept           (accept),
      .i_gate_invalid     (gate_invalid),
      .i_quiet            (quiet),
      .o_blk_done         (blk_done),
      .o_blk_s1           (blk_s1),
      .o_blk_alt          (blk_alt),
      .o_blk_s2           (blk_s2),
      .o_blk_x            (blk_x),
      .o_blk_cnt          (blk_cnt),
      .o_blk_ovr          (blk_ovr),
      .i_ovr              (q_ovr),
      .i_blk_verdict_valid(blk_verdict_valid),
      .i_blk_pass         (blk_pass),
      .o_snap_valid       (snap_valid),
      .o_snap_s1          (snap_s1),
      .o_snap_alt         (snap_alt),
      .o_snap_s2          (snap_s2),
      .o_snap_x           (snap_x),
      .o_snap_cnt         (snap_cnt),
      .o_snap_gated       (snap_gated),
      .o_snap_win_log2    (snap_win_log2),
      .o_snap_sat         (snap_sat),
      .o_snap_bypass      (snap_bypass),
      .o_snap_apply       (snap_apply),
      .o_snap_tracking    (snap_tracking),
      .o_win_count        (win_count),
      .o_acc_sat          (acc_sat),
      .i_verdict_valid    (verdict_valid),
      .i_eligible         (eligible),
      .i_est_log2         (est_cfg.est_log2),
      .i_est_cold_log2    (est_cfg.est_cold_log2),
      .i_floor_log2       (est_cfg.floor_log2),
      .i_cold             (cold),
      .i_sum_rd           (sum_rd),
      .i_sum_mode         (sum_mode),
      .i_sum_sel          (sum_sel),
      .o_sum_data         (sum_data),
      .o_epoch_end        (epoch_end),
      .o_est_epoch        (est_epoch),
      .o_est_used         (est_used),
      .o_est_drop         (est_drop),
      .o_est_sat          (est_sat),
      .o_beat             (beat_ctx)
  );

  // the step schedule starts cold again at an override and while the mode is not tracking
  assign cold_restart = head_tag.apply | (mode != MODE_TRACKING);

  always_comb begin
    est_loop_cfg             = '0;
    est_loop_cfg.hold_log2   = EST_HOLD_W'(est_cfg.hold_log2);
    est_loop_cfg.kg_cold     = 4'(est_cfg.kg_cold);
    est_loop_cfg.ks_cold     = 4'(est_cfg.ks_cold);
    est_loop_cfg.n_cold      = 8'(est_cfg.n_cold);
    est_loop_cfg.conv_epochs = 8'(est_cfg.conv_epochs);
  end

  tic_loop #(
      .NUM_CH(NUM_CH),
      .DATA_W(DATA_W)
  ) u_loop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (loop_cfg),
      .i_est_cfg      (est_loop_cfg),
      .i_loop_en      (loop_en),
      .i_verdict_valid(verdict_valid),
      .i_eligible     (eligible),
      .i_epoch_end    (epoch_end),
      .i_cold_restart (cold_restart),
      .i_override     (head_tag.apply),
      .i_snap_s1      (snap_s1),
      .i_snap_s2      (snap_s2),
      .i_snap_cnt     (snap_cnt),
      .i_state_off    (state_off),
      .i_state_gain   (state_gain),
      .i_state_skew   (state_skew),
      .o_loop_start   (loop_start),
      .o_loop_done    (loop_done),
      .o_shd_we       (shd_we),
      .o_shd_ch       (shd_ch),
      .o_shd_off      (shd_off),
      .o_shd_gain     (shd_gain),
      .o_shd_skew     (shd_skew),
      .o_sum_rd       (sum_rd),
      .o_sum_mode     (sum_mode),
      .o_sum_sel      (sum_sel),
      .i_sum_data     (sum_data),
      .i_beat         (beat_ctx),
      .o_converged    (converged),
      .o_clamp_hit    (clamp_hit),
      .o_cold         (cold),
      .o_est_held     (est_held),
      .o_gs_update    (gs_update)
  );

  tic_regs #(
      .NUM_CH   (NUM_CH),
      .DATA_W   (DATA_W),
      .DIFF_TAPS(DIFF_TAPS)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_mode           (mode),
      .o_loop_en        (loop_en),
      .o_win_log2       (win_log2_cfg),
      .o_apply          (apply_req),
      .o_fg_off         (fg_off),
      .o_fg_gain        (fg_gain),
      .o_fg_skew        (fg_skew),
      .o_loop_cfg       (loop_cfg),
      .o_qual_cfg       (qual_cfg),
      .o_est_cfg        (est_cfg),
      .i_act_off        (act_off),
      .i_act_gain       (act_gain),
      .i_act_skew       (act_skew),
      .i_epoch          (epoch),
      .i_apply_pending  (apply_pending),
      .i_result_pending (result_pending),
      .i_win_count      (win_count),
      .i_snap_s1        (snap_s1),
      .i_snap_alt       (snap_alt),
      .i_snap_s2        (snap_s2),
      .i_snap_x         (snap_x),
      .i_snap_cnt       (snap_cnt),
      .i_snap_gated     (snap_gated),
      .i_snap_win_log2  (snap_win_log2),
      .i_snap_sat       (snap_sat),
      .i_ovr_ch         (ovr_ch),
      .i_sat_ch         (sat_ch),
      .i_acc_sat        (acc_sat),
      .i_clamp_hit      (clamp_hit),
      .i_converged      (converged),
      .i_verdict_valid  (verdict_valid),
      .i_eligible       (eligible),
      .i_win_reasons    (win_reasons),
      .i_win_blk_reasons(win_blk_reasons),
      .i_freeze         (freeze),
      .i_est_epoch      (est_epoch),
      .i_est_used       (est_used),
      .i_est_drop       (est_drop),
      .i_est_held       (est_held),
      .i_est_sat        (est_sat)
  );

  // latency token
`ifndef SYNTHESIS
  logic [LATENCY-1:0] valid_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[LATENCY-2:0], i_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_tag.valid == valid_pipe_r[LATENCY-1]);
`endif

endmodule
