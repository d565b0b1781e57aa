// the cover modules of every unit share this file, each bound into its own unit
/* verilator lint_off DECLFILENAME */

module tic_cover_coef
  import tic_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_wstart,
    input logic                  i_apply,
    input logic                  i_apply_pending,
    input logic                  i_result_pending,
    input logic                  i_busy,
    input logic                  i_loop_start,
    input logic                  i_tracking,
    input logic                  i_en_cleared,
    input logic                  i_apply_swap,
    input logic                  i_loop_swap,
    input logic [WIN_LOG2_W-1:0] i_win_log2,
    input logic [WIN_LOG2_W-1:0] i_win_log2_next
);

  // causes seen since the engine started on the pending result
  logic left_r;
  logic cleared_r;
  logic crossed_r;
  logic left;
  logic cleared;
  logic dropped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r    <= 1'b0;
      cleared_r <= 1'b0;
      crossed_r <= 1'b0;
    end else if (i_loop_start) begin
      left_r    <= ~i_tracking;
      cleared_r <= 1'b0;
      crossed_r <= i_wstart;
    end else begin
      left_r    <= left_r | ~i_tracking;
      cleared_r <= cleared_r | i_en_cleared;
      crossed_r <= crossed_r | (i_wstart & i_busy);
    end
  end

  assign left = left_r | ~i_tracking;
  assign cleared = cleared_r | i_en_cleared;
  assign dropped = i_wstart & ~i_apply_pending & i_result_pending & ~i_loop_swap;

  // swap at a window start
  cp_swap_override :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_swap);
  cp_swap_loop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_swap);
  cp_swap_drop_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dropped && left && !cleared && !crossed_r);
  cp_swap_drop_enable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dropped && cleared && !left && !crossed_r);

  // writes meeting the window start
  cp_apply_at_wstart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_wstart);
  cp_window_length_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wstart && i_win_log2_next != i_win_log2);

  // reset in flight
  cp_reset_apply_pending :
  cover property (@(posedge i_clk) !i_rst_n && i_apply_pending);
  cp_reset_loop_running :
  cover property (@(posedge i_clk) !i_rst_n && i_busy);

endmodule

module tic_cover_qual_sub
  import tic_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_judged,
    input logic            i_loud,
    input logic [BR_W-1:0] i_reasons,
    input logic            i_gate
);

  // sub-block tone test
  cp_sub_tone_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judged && i_reasons[BR_TONE_DC]);
  cp_sub_tone_alt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judged && i_reasons[BR_TONE_ALT]);
  cp_sub_below_floor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judged && !i_loud);
  cp_sub_gate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_gate);

endmodule

module tic_cover_qual
  import tic_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_judge,
    input logic [BR_W-1:0] i_blk_reasons,
    input logic            i_verdict_valid,
    input logic [WR_W-1:0] i_win_reasons
);

  // block fail reasons
  cp_blk_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_EMPTY]);
  cp_blk_overrange :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_OVR]);
  cp_blk_silence :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_SILENCE]);
  cp_blk_tone_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_TONE_DC]);
  cp_blk_tone_alt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_TONE_ALT]);
  cp_blk_near_dc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_RHO_DC]);
  cp_blk_near_nyquist :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_judge && i_blk_reasons[BR_RHO_NYQ]);

  // window reasons
  cp_win_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && i_win_reasons[WR_FILL]);
  cp_win_gate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && i_win_reasons[WR_GATE]);
  cp_win_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict_valid && i_win_reasons[WR_SAT]);
  cp_win_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && i_win_reasons[WR_BYPASS]);
  cp_win_not_tracking :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && i_win_reasons[WR_NOT_TRACKING]);
  cp_win_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && i_win_reasons[WR_APPLY]);

endmodule

module tic_cover_stats
  import tic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_bypass,
    input logic i_word_accept,
    input logic i_word_ovr,
    input logic i_blk_verdict_valid,
    input logic i_blk_pass,
    input logic i_pass_blk,
    input logic i_pass_before,
    input logic i_acc_sat,
    input logic i_wstart,
    input logic i_apply,
    input logic i_est_restart
);

  // the first two verdicts after reset have no real block before the middle one
  logic [1:0] verdicts_r;
  logic       prev_valid_r;
  logic       prev_bypass_r;
  logic       apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdicts_r    <= '0;
      prev_valid_r  <= 1'b0;
      prev_bypass_r <= 1'b0;
      apply_r       <= 1'b0;
    end else begin
      if (i_blk_verdict_valid && verdicts_r != 2'd2) begin
        verdicts_r <= verdicts_r + 1'b1;
      end
      prev_valid_r  <= i_valid;
      prev_bypass_r <= i_bypass;
      apply_r       <= i_wstart & i_apply;
    end
  end

  // block folding
  cp_blk_neighbour_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_blk_verdict_valid && verdicts_r == 2'd2 && i_pass_blk && !(i_pass_before && i_blk_pass));
  cp_stats_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_sat);
  cp_ovr_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word_accept && i_word_ovr);

  // mode changes under traffic
  cp_bypass_to_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_valid_r && prev_bypass_r && i_valid && !i_bypass);
  cp_corrected_to_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_valid_r && !prev_bypass_r && i_valid && i_bypass);

  // estimator restarts, the override flag taken one register later like the restart
  cp_est_restart_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_est_restart && !apply_r);
  cp_est_restart_override :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_est_restart && apply_r);

endmodule

module tic_cover_est_ctrl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_complete,
    input logic i_bad,
    input logic i_blind,
    input logic i_epoch_end,
    input logic i_restart,
    input logic i_cap_slot,
    input logic i_paused,
    input logic i_first_end,
    input logic i_cap_word,
    input logic i_word_quiet,
    input logic i_word_ok
);

  // block dropped for one reason alone
  cp_est_drop_gated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_complete && i_bad && !i_blind && !i_epoch_end && !i_restart);
  cp_est_drop_blind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_complete && i_blind && !i_bad && !i_epoch_end && !i_restart);
  cp_est_drop_epoch_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_complete && i_epoch_end && !i_bad && !i_blind && !i_restart);
  cp_est_drop_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_complete && i_restart && !i_bad && !i_blind && !i_epoch_end);

  // capture word refused for its quiet sub-block alone
  cp_est_capture_quiet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_word && i_word_quiet && i_word_ok);

  // epochs and weights
  cp_est_capture_paused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_slot && i_paused);
  cp_est_first_epoch_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_end);

endmodule

module tic_cover_loop
  import tic_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_clamp_hit,
    input logic       i_converged,
    input logic       i_done,
    input logic       i_gs_update,
    input logic       i_cold_run
);

  // loop results
  cp_clamp_offset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clamp_hit[EN_OFF]);
  cp_clamp_gain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clamp_hit[EN_GAIN]);
  cp_clamp_skew :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clamp_hit[EN_SKEW]);
  cp_converged_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_converged));

  // epoch runs that move gain or skew
  cp_epoch_update_cold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_gs_update && i_cold_run);
  cp_epoch_update_tracking :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_gs_update && !i_cold_run);

endmodule

module tic_cover_loop_solve #(
    parameter int MODES = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_done,
    input logic [MODES-1:0] i_held,
    input logic             i_update
);

  // mode holds
  cp_solve_some_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_held != '0 && i_update);
  cp_solve_all_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && !i_update);

endmodule

// verilog_lint: waive module-filename
module tic_cover_regs
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input logic [       1:0] i_paddr_low,
    input logic              i_pslverr,
    input logic              i_no_setup,
    input logic              i_sel_none,
    input logic              i_sel_ro,
    input logic              i_wr_en,
    input logic              i_sel_sticky_ovr,
    input logic              i_sel_sticky_osat,
    input logic              i_sel_sticky_misc,
    input logic              i_sel_irq_status,
    input logic [      15:0] i_set_mask,
    input logic [NUM_CH-1:0] i_ovr_ch,
    input logic [NUM_CH-1:0] i_sat_ch,
    input logic [       5:0] i_misc_set,
    input logic [ IRQ_W-1:0] i_irq_set,
    input logic [ IRQ_W-1:0] i_irq_status
);

  logic misaligned;
  logic w1c_race;
  logic rst_n_r;

  assign misaligned = i_paddr_low != 2'b00;

  assign w1c_race = i_wr_en
      & ((i_sel_sticky_ovr & (|(i_set_mask & 16'(i_ovr_ch))))
      | (i_sel_sticky_osat & (|(i_set_mask & 16'(i_sat_ch))))
      | (i_sel_sticky_misc & (|(i_set_mask & 16'(i_misc_set))))
      | (i_sel_irq_status & (|(i_set_mask & 16'(i_irq_set)))));

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // error classes, leaving out an access with no setup of its own, which errs at any address
  cp_pslverr_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pslverr && !i_no_setup && i_sel_none && !misaligned);
  cp_pslverr_misaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pslverr && !i_no_setup && misaligned);
  cp_pslverr_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pslverr && !i_no_setup && i_pwrite && i_sel_ro);
  cp_pslverr_illegal_value :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pslverr && !i_no_setup && i_pwrite && !i_sel_none && !i_sel_ro);

  // setup phase in the first cycle after reset
  cp_read_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !rst_n_r && i_psel && !i_penable && !i_pwrite);
  cp_write_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !rst_n_r && i_psel && !i_penable && i_pwrite);
  cp_access_through_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !rst_n_r && i_no_setup && i_pslverr);

  // events
  cp_w1c_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w1c_race);
  cp_irq_converged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_irq_set[IRQ_CONVERGED] && !i_irq_status[IRQ_CONVERGED]);
  cp_irq_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_irq_set[IRQ_SATURATION] && !i_irq_status[IRQ_SATURATION]);
  cp_irq_freeze :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_irq_set[IRQ_FREEZE] && !i_irq_status[IRQ_FREEZE]);
  cp_output_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_sat_ch);

endmodule

/* verilator lint_on DECLFILENAME */

bind tic_coef tic_cover_coef u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_wstart        (wstart_r),
    .i_apply         (i_apply),
    .i_apply_pending (apply_pending_r),
    .i_result_pending(result_pending_r),
    .i_busy          (busy_r),
    .i_loop_start    (i_loop_start),
    .i_tracking      (tracking),
    .i_en_cleared    (|(en_start_r & ~i_loop_en)),
    .i_apply_swap    (apply_swap),
    .i_loop_swap     (loop_swap),
    .i_win_log2      (win_log2_r),
    .i_win_log2_next (win_log2_legal)
);

bind tic_qual tic_cover_qual u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_judge        (judge_r),
    .i_blk_reasons  (blk_reasons),
    .i_verdict_valid(o_verdict_valid),
    .i_win_reasons  (o_win_reasons)
);

bind tic_qual_sub tic_cover_qual_sub u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_judged (total_valid_r),
    .i_loud   (loud_r),
    .i_reasons(reasons),
    .i_gate   (o_gate)
);

bind tic_stats tic_cover_stats u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_valid            (i_tag.valid),
    .i_bypass           (i_tag.bypass),
    .i_word_accept      (ctl_word.accept),
    .i_word_ovr         (ctl_word.ovr),
    .i_blk_verdict_valid(i_blk_verdict_valid),
    .i_blk_pass         (i_blk_pass),
    .i_pass_blk         (pass_blk_r),
    .i_pass_before      (pass_before_r),
    .i_acc_sat          (o_acc_sat),
    .i_wstart           (tag_r.wstart),
    .i_apply            (tag_r.apply),
    .i_est_restart      (est_restart_r)
);

bind tic_est_ctrl tic_cover_est_ctrl u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_complete    (complete),
    .i_bad         (ent_bad_r[done_ent]),
    .i_blind       (ent_blind_r[done_ent]),
    .i_epoch_end   (ent_epoch_r[done_ent]),
    .i_restart     (ent_restart_r[done_ent]),
    .i_cap_slot    (cap_slot),
    .i_paused      (paused),
    .i_first_end   (i_verdict_valid & first_end),
    .i_cap_word    (live & cap_on),
    .i_word_quiet  (i_quiet),
    .i_word_ok     (i_accept & ~i_bypass & ~i_ovr)
);

bind tic_loop tic_cover_loop u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clamp_hit(o_clamp_hit),
    .i_converged(o_converged),
    .i_done     (o_loop_done),
    .i_gs_update(o_gs_update),
    .i_cold_run (cold_run_r)
);

bind tic_loop_solve tic_cover_loop_solve #(
    .MODES(MODES)
) u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_done  (o_done),
    .i_held  (o_held),
    .i_update(o_update)
);

bind tic_regs tic_cover_regs #(
    .NUM_CH(NUM_CH)
) u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr_low      (i_paddr[1:0]),
    .i_pslverr        (o_pslverr),
    .i_no_setup       (orphan),
    .i_sel_none       (sel == SEL_NONE),
    .i_sel_ro         (sel_ro),
    .i_wr_en          (wr_en),
    .i_sel_sticky_ovr (sel == SEL_STICKY_OVR),
    .i_sel_sticky_osat(sel == SEL_STICKY_OSAT),
    .i_sel_sticky_misc(sel == SEL_STICKY_MISC),
    .i_sel_irq_status (sel == SEL_IRQ_STATUS),
    .i_set_mask       (set_mask[15:0]),
    .i_ovr_ch         (i_ovr_ch),
    .i_sat_ch         (i_sat_ch),
    .i_misc_set       (misc_set),
    .i_irq_set        (irq_set),
    .i_irq_status     (irq_status_r)
);
