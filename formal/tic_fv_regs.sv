module tic_fv_regs
  import tic_pkg::*;
#(
    parameter int NUM_CH = 4,
    parameter int DATA_W = 10,
    parameter int DIFF_TAPS = 7
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic [ APB_ADDR_W-1:0]             i_paddr,
    input logic [           31:0]             i_pwdata,
    input logic [            3:0]             i_pstrb,
    input logic [            2:0]             i_pprot,
    input logic [     NUM_CH-1:0][ OFF_W-1:0] i_act_off,
    input logic [     NUM_CH-1:0][GAIN_W-1:0] i_act_gain,
    input logic [     NUM_CH-1:0][SKEW_W-1:0] i_act_skew,
    input logic [           31:0]             i_epoch,
    input logic                               i_apply_pending,
    input logic                               i_result_pending,
    input logic [           31:0]             i_win_count,
    input logic [     NUM_CH-1:0][ ACC_W-1:0] i_snap_s1,
    input logic [     NUM_CH-1:0][ ACC_W-1:0] i_snap_alt,
    input logic [     NUM_CH-1:0][ ACC_W-1:0] i_snap_s2,
    input logic [     NUM_CH-1:0][ ACC_W-1:0] i_snap_x,
    input logic [ WORD_CNT_W-1:0]             i_snap_cnt,
    input logic [ WORD_CNT_W-1:0]             i_snap_gated,
    input logic [ WIN_LOG2_W-1:0]             i_snap_win_log2,
    input logic                               i_snap_sat,
    input logic [     NUM_CH-1:0]             i_ovr_ch,
    input logic [     NUM_CH-1:0]             i_sat_ch,
    input logic                               i_acc_sat,
    input logic [            2:0]             i_clamp_hit,
    input logic                               i_converged,
    input logic                               i_verdict_valid,
    input logic                               i_eligible,
    input logic [       WR_W-1:0]             i_win_reasons,
    input logic [       BR_W-1:0]             i_win_blk_reasons,
    input logic                               i_freeze,
    input logic [EST_EPOCH_W-1:0]             i_est_epoch,
    input logic [ EST_USED_W-1:0]             i_est_used,
    input logic [ EST_DROP_W-1:0]             i_est_drop,
    input logic [   NUM_CH/2-1:0]             i_est_held,
    input logic                               i_est_sat
);

  logic      [          31:0]             prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;
  mode_e                                  mode;
  logic      [           2:0]             loop_en;
  logic      [WIN_LOG2_W-1:0]             win_log2;
  logic                                   apply;
  logic      [    NUM_CH-1:0][ OFF_W-1:0] fg_off;
  logic      [    NUM_CH-1:0][GAIN_W-1:0] fg_gain;
  logic      [    NUM_CH-1:0][SKEW_W-1:0] fg_skew;
  loop_cfg_t                              loop_cfg;
  qual_cfg_t                              qual_cfg;
  est_cfg_t                               est_cfg;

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
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .o_mode           (mode),
      .o_loop_en        (loop_en),
      .o_win_log2       (win_log2),
      .o_apply          (apply),
      .o_fg_off         (fg_off),
      .o_fg_gain        (fg_gain),
      .o_fg_skew        (fg_skew),
      .o_loop_cfg       (loop_cfg),
      .o_qual_cfg       (qual_cfg),
      .o_est_cfg        (est_cfg),
      .i_act_off        (i_act_off),
      .i_act_gain       (i_act_gain),
      .i_act_skew       (i_act_skew),
      .i_epoch          (i_epoch),
      .i_apply_pending  (i_apply_pending),
      .i_result_pending (i_result_pending),
      .i_win_count      (i_win_count),
      .i_snap_s1        (i_snap_s1),
      .i_snap_alt       (i_snap_alt),
      .i_snap_s2        (i_snap_s2),
      .i_snap_x         (i_snap_x),
      .i_snap_cnt       (i_snap_cnt),
      .i_snap_gated     (i_snap_gated),
      .i_snap_win_log2  (i_snap_win_log2),
      .i_snap_sat       (i_snap_sat),
      .i_ovr_ch         (i_ovr_ch),
      .i_sat_ch         (i_sat_ch),
      .i_acc_sat        (i_acc_sat),
      .i_clamp_hit      (i_clamp_hit),
      .i_converged      (i_converged),
      .i_verdict_valid  (i_verdict_valid),
      .i_eligible       (i_eligible),
      .i_win_reasons    (i_win_reasons),
      .i_win_blk_reasons(i_win_blk_reasons),
      .i_freeze         (i_freeze),
      .i_est_epoch      (i_est_epoch),
      .i_est_used       (i_est_used),
      .i_est_drop       (i_est_drop),
      .i_est_held       (i_est_held),
      .i_est_sat        (i_est_sat)
  );

  // held configuration as one word
  localparam int CFG_W = $bits(
      mode
  ) + $bits(
      loop_en
  ) + $bits(
      win_log2
  ) + $bits(
      fg_off
  ) + $bits(
      fg_gain
  ) + $bits(
      fg_skew
  ) + $bits(
      loop_cfg
  ) + $bits(
      qual_cfg
  ) + $bits(
      est_cfg
  ) + IRQ_W;

  // STICKY_MISC is widened to 32 bits, because its width is local to tic_regs
  localparam int STATUS_W = 2 * NUM_CH + 32 + IRQ_W;

  logic [   CFG_W-1:0] cfg;
  logic [   CFG_W-1:0] cfg_r;
  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] status_r;
  logic                run_r;
  logic                setup_r;
  logic                started_r;
  logic                read_wait_r;
  logic                write_ok_r;
  logic                write_err_r;
  logic                saturation_r;
  logic                saturation_seen;
  logic                access;
  logic                no_setup;
  logic                no_setup_r;
  logic                fg_legal;
  logic                held_legal;
  logic                irq_expected;

  assign cfg = {
    mode, loop_en, win_log2, fg_off, fg_gain, fg_skew, loop_cfg, qual_cfg, est_cfg, u_regs.irq_en_r
  };
  assign status = {
    u_regs.sticky_ovr_r, u_regs.sticky_osat_r, 32'(u_regs.sticky_misc_r), u_regs.irq_status_r
  };
  assign access = i_rst_n && i_psel && i_penable;
  assign no_setup = access && !started_r;
  assign saturation_seen = u_regs.irq_status_r[IRQ_SATURATION];
  assign irq_expected = i_rst_n && (|(u_regs.irq_status_r & u_regs.irq_en_r));

  always_comb begin
    fg_legal = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      if ($signed(fg_off[c]) > OFF_W'(OFF_CLAMP) || $signed(fg_off[c]) < -OFF_W'(OFF_CLAMP))
        fg_legal = 1'b0;
      if ($signed(fg_gain[c]) > GAIN_W'(GAIN_CLAMP) || $signed(fg_gain[c]) < -GAIN_W'(GAIN_CLAMP))
        fg_legal = 1'b0;
      if ($signed(fg_skew[c]) > SKEW_W'(SKEW_CLAMP) || $signed(fg_skew[c]) < -SKEW_W'(SKEW_CLAMP))
        fg_legal = 1'b0;
    end
  end

  assign held_legal = fg_legal && mode != 2'd3 && loop_cfg.conv_windows != '0
      && est_cfg.conv_epochs != '0
      && win_log2 >= WIN_LOG2_W'(WIN_LOG2_MIN) && win_log2 <= WIN_LOG2_W'(WIN_LOG2_MAX);

  // previous cycle, and whether a transfer has had its setup phase
  always_ff @(posedge i_clk) begin
    cfg_r        <= cfg;
    status_r     <= status;
    no_setup_r   <= no_setup;
    run_r        <= i_rst_n;
    setup_r      <= i_rst_n && i_psel && !i_penable;
    started_r    <= i_rst_n && i_psel && (!i_penable || (started_r && !pready));
    read_wait_r  <= access && started_r && !i_pwrite && !pready;
    write_ok_r   <= pready && i_pwrite && !pslverr;
    write_err_r  <= pslverr && i_pwrite;
    saturation_r <= i_rst_n && ((|i_ovr_ch) || (|i_sat_ch) || i_acc_sat || i_est_sat);
  end

  // the proof starts in reset
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // apb response
  a_fv_pslverr_with_pready :
  assert property (@(posedge i_clk) !pslverr || pready);
  a_fv_pready_in_access :
  assert property (@(posedge i_clk) !pready || access);
  a_fv_quiet_in_reset :
  assert property (@(posedge i_clk) i_rst_n || (!pready && !irq && prdata == '0));
  a_fv_prdata_on_read :
  assert property (@(posedge i_clk) prdata == '0 || (pready && !i_pwrite));
  a_fv_write_no_wait :
  assert property (@(posedge i_clk) !(started_r && access && i_pwrite) || pready);
  a_fv_read_one_wait :
  assert property (@(posedge i_clk) !(pready && !i_pwrite && started_r) || read_wait_r);
  a_fv_read_completes :
  assert property (@(posedge i_clk) !(read_wait_r && access && !i_pwrite) || pready);
  a_fv_first_read_waits :
  assert property (@(posedge i_clk) !(setup_r && access && !i_pwrite) || !pready);

  // an access with no setup of its own, as after a reset under a held transfer
  a_fv_no_setup_errs :
  assert property (@(posedge i_clk) !no_setup || (pready && pslverr && prdata == '0 && !apply));
  a_fv_no_setup_no_effect :
  assert property (@(posedge i_clk)
      !i_rst_n || !no_setup_r || (cfg == cfg_r && (status_r & ~status) == '0));

  // register effects
  a_fv_config_by_write :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || cfg == cfg_r || write_ok_r);
  a_fv_error_no_effect :
  assert property (@(posedge i_clk) !i_rst_n || !write_err_r || cfg == cfg_r);
  a_fv_apply_on_legal_write :
  assert property (@(posedge i_clk) !apply || (pready && i_pwrite && !pslverr));
  a_fv_config_legal :
  assert property (@(posedge i_clk) !i_rst_n || held_legal);

  // interrupt
  a_fv_irq :
  assert property (@(posedge i_clk) irq == irq_expected);
  a_fv_saturation_sets :
  assert property (@(posedge i_clk) !i_rst_n || !saturation_r || saturation_seen);

endmodule
