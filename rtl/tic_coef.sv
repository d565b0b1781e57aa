module tic_coef
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_valid,
    input  mode_e                                            i_mode,
    input  logic      [               2:0]                   i_loop_en,
    input  logic      [    WIN_LOG2_W-1:0]                   i_win_log2,
    input  logic                                             i_apply,
    input  logic      [        NUM_CH-1:0][       OFF_W-1:0] i_fg_off,
    input  logic      [        NUM_CH-1:0][      GAIN_W-1:0] i_fg_gain,
    input  logic      [        NUM_CH-1:0][      SKEW_W-1:0] i_fg_skew,
    input  logic                                             i_loop_start,
    input  logic                                             i_loop_done,
    input  logic                                             i_loop_restart,
    input  logic                                             i_shd_we,
    input  logic      [$clog2(NUM_CH)-1:0]                   i_shd_ch,
    input  logic      [   OFF_STATE_W-1:0]                   i_shd_off,
    input  logic      [  GAIN_STATE_W-1:0]                   i_shd_gain,
    input  logic      [  SKEW_STATE_W-1:0]                   i_shd_skew,
    output word_tag_t                                        o_tag,
    output logic      [    WIN_LOG2_W-1:0]                   o_win_log2,
    output logic      [        NUM_CH-1:0][       OFF_W-1:0] o_act_off,
    output logic      [        NUM_CH-1:0][      GAIN_W-1:0] o_act_gain,
    output logic      [        NUM_CH-1:0][      SKEW_W-1:0] o_act_skew,
    output logic      [        NUM_CH-1:0][ OFF_STATE_W-1:0] o_state_off,
    output logic      [        NUM_CH-1:0][GAIN_STATE_W-1:0] o_state_gain,
    output logic      [        NUM_CH-1:0][SKEW_STATE_W-1:0] o_state_skew,
    output logic      [              31:0]                   o_epoch,
    output logic                                             o_apply_pending,
    output logic                                             o_result_pending
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam int CNT_W = WIN_LOG2_MAX + CH_W - 4;
  localparam int HALF = 1 << (STATE_FRAC - 1);

  // window counter
  logic [     CNT_W-1:0] count_r;
  logic [     CNT_W-1:0] count_nxt;
  logic [     CNT_W-1:0] last_r;
  logic [     CNT_W-1:0] last_nxt;
  logic                  wstart_r;
  logic                  wstart_nxt;
  logic [WIN_LOG2_W-1:0] win_log2_r;
  logic [WIN_LOG2_W-1:0] win_log2_nxt;
  logic [WIN_LOG2_W-1:0] win_log2_legal;

  // register writes are checked, the clamp only keeps the counter sane
  always_comb begin
    win_log2_legal = i_win_log2;
    if (i_win_log2 < WIN_LOG2_W'(WIN_LOG2_MIN)) begin
      win_log2_legal = WIN_LOG2_W'(WIN_LOG2_MIN);
    end else if (i_win_log2 > WIN_LOG2_W'(WIN_LOG2_MAX)) begin
      win_log2_legal = WIN_LOG2_W'(WIN_LOG2_MAX);
    end
  end

  always_comb begin
    win_log2_nxt = win_log2_r;
    last_nxt     = last_r;
    if (wstart_r) begin
      win_log2_nxt = win_log2_legal;
      for (int i = 0; i < CNT_W; i++) begin
        last_nxt[i] = (i + 4 < int'(win_log2_legal) + CH_W);
      end
    end

    wstart_nxt = (count_r == last_r);
    count_nxt  = wstart_nxt ? '0 : count_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      last_r     <= '1;
      wstart_r   <= 1'b1;
      win_log2_r <= WIN_LOG2_W'(WIN_LOG2_RESET);
    end else begin
      count_r    <= count_nxt;
      last_r     <= last_nxt;
      wstart_r   <= wstart_nxt;
      win_log2_r <= win_log2_nxt;
    end
  end

  // swap decision
  logic       tracking;
  logic       apply_pending_r;
  logic       apply_pending_nxt;
  logic       result_pending_r;
  logic       result_pending_nxt;
  logic       result_restart_r;
  logic       busy_r;
  logic       busy_nxt;
  logic       cancel_r;
  logic       cancel_nxt;
  logic       cancel_now;
  logic [2:0] en_start_r;
  logic [2:0] en_start_nxt;
  logic       apply_swap;
  logic       loop_swap;

  assign tracking = (i_mode == MODE_TRACKING);
  assign cancel_now = cancel_r | ~tracking | (|(en_start_r & ~i_loop_en));
  assign apply_swap = wstart_r & apply_pending_r;
  assign loop_swap = wstart_r & ~apply_pending_r & result_pending_r & ~cancel_now;

  // an apply written in a window's first cycle waits for the next window
  assign apply_pending_nxt = i_apply | (apply_pending_r & ~wstart_r);

  // a window start from the engine's start to its done cancels the result, because
  // it would be swapped a window late or be based on a loop state that has moved
  always_comb begin
    busy_nxt           = busy_r;
    result_pending_nxt = result_pending_r;
    cancel_nxt         = cancel_now;
    en_start_nxt       = en_start_r;

    if (wstart_r) begin
      result_pending_nxt = 1'b0;
      if (busy_r) begin
        cancel_nxt = 1'b1;
      end
    end

    if (i_loop_done) begin
      busy_nxt           = 1'b0;
      result_pending_nxt = 1'b1;
    end

    if (i_loop_start) begin
      busy_nxt           = 1'b1;
      result_pending_nxt = 1'b0;
      cancel_nxt         = ~tracking | wstart_r;
      en_start_nxt       = i_loop_en;
    end
  end

  // the result's gain or skew update restarts the estimator epoch at its swap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_restart_r <= 1'b0;
    end else if (i_loop_done) begin
      result_restart_r <= i_loop_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_pending_r  <= 1'b0;
      result_pending_r <= 1'b0;
      busy_r           <= 1'b0;
      cancel_r         <= 1'b0;
      en_start_r       <= '0;
    end else begin
      apply_pending_r  <= apply_pending_nxt;
      result_pending_r <= result_pending_nxt;
      busy_r           <= busy_nxt;
      cancel_r         <= cancel_nxt;
      en_start_r       <= en_start_nxt;
    end
  end

  // banks
  logic [NUM_CH-1:0][OFF_STATE_W-1:0] shd_off_r;
  logic [NUM_CH-1:0][OFF_STATE_W-1:0] shd_off_nxt;
  logic [NUM_CH-1:0][GAIN_STATE_W-1:0] shd_gain_r;
  logic [NUM_CH-1:0][GAIN_STATE_W-1:0] shd_gain_nxt;
  logic [NUM_CH-1:0][SKEW_STATE_W-1:0] shd_skew_r;
  logic [NUM_CH-1:0][SKEW_STATE_W-1:0] shd_skew_nxt;
  logic [NUM_CH-1:0][OFF_STATE_W-1:0] state_off_r;
  logic [NUM_CH-1:0][OFF_STATE_W-1:0] state_off_nxt;
  logic [NUM_CH-1:0][GAIN_STATE_W-1:0] state_gain_r;
  logic [NUM_CH-1:0][GAIN_STATE_W-1:0] state_gain_nxt;
  logic [NUM_CH-1:0][SKEW_STATE_W-1:0] state_skew_r;
  logic [NUM_CH-1:0][SKEW_STATE_W-1:0] state_skew_nxt;
  logic [NUM_CH-1:0][OFF_W-1:0] act_off_r;
  logic [NUM_CH-1:0][OFF_W-1:0] act_off_nxt;
  logic [NUM_CH-1:0][GAIN_W-1:0] act_gain_r;
  logic [NUM_CH-1:0][GAIN_W-1:0] act_gain_nxt;
  logic [NUM_CH-1:0][SKEW_W-1:0] act_skew_r;
  logic [NUM_CH-1:0][SKEW_W-1:0] act_skew_nxt;
  logic [NUM_CH-1:0][OFF_W-1:0] round_off;
  logic [NUM_CH-1:0][GAIN_W-1:0] round_gain;
  logic [NUM_CH-1:0][SKEW_W-1:0] round_skew;
  logic [31:0] epoch_r;

  // round the shadow to the active lsb, the top half code clamps
  always_comb begin
    logic [ OFF_STATE_W:0] sum_off;
    logic [GAIN_STATE_W:0] sum_gain;
    logic [SKEW_STATE_W:0] sum_skew;
    for (int c = 0; c < NUM_CH; c++) begin
      sum_off = {shd_off_r[c][OFF_STATE_W-1], shd_off_r[c]} + (OFF_STATE_W + 1)'(HALF);
      sum_gain = {shd_gain_r[c][GAIN_STATE_W-1], shd_gain_r[c]} + (GAIN_STATE_W + 1)'(HALF);
      sum_skew = {shd_skew_r[c][SKEW_STATE_W-1], shd_skew_r[c]} + (SKEW_STATE_W + 1)'(HALF);

      round_off[c] = sum_off[OFF_STATE_W-1:STATE_FRAC];
      if (sum_off[OFF_STATE_W] != sum_off[OFF_STATE_W-1]) begin
        round_off[c] = {1'b0, {(OFF_W - 1) {1'b1}}};
      end

      round_gain[c] = sum_gain[GAIN_STATE_W-1:STATE_FRAC];
      if (sum_gain[GAIN_STATE_W] != sum_gain[GAIN_STATE_W-1]) begin
        round_gain[c] = {1'b0, {(GAIN_W - 1) {1'b1}}};
      end

      round_skew[c] = sum_skew[SKEW_STATE_W-1:STATE_FRAC];
      if (sum_skew[SKEW_STATE_W] != sum_skew[SKEW_STATE_W-1]) begin
        round_skew[c] = {1'b0, {(SKEW_W - 1) {1'b1}}};
      end
    end
  end

  always_comb begin
    shd_off_nxt  = shd_off_r;
    shd_gain_nxt = shd_gain_r;
    shd_skew_nxt = shd_skew_r;
    if (i_shd_we) begin
      shd_off_nxt[i_shd_ch]  = i_shd_off;
      shd_gain_nxt[i_shd_ch] = i_shd_gain;
      shd_skew_nxt[i_shd_ch] = i_shd_skew;
    end
  end

  always_comb begin
    act_off_nxt    = act_off_r;
    act_gain_nxt   = act_gain_r;
    act_skew_nxt   = act_skew_r;
    state_off_nxt  = state_off_r;
    state_gain_nxt = state_gain_r;
    state_skew_nxt = state_skew_r;
    if (apply_swap) begin
      act_off_nxt  = i_fg_off;
      act_gain_nxt = i_fg_gain;
      act_skew_nxt = i_fg_skew;
      for (int c = 0; c < NUM_CH; c++) begin
        state_off_nxt[c]  = {i_fg_off[c], {STATE_FRAC{1'b0}}};
        state_gain_nxt[c] = {i_fg_gain[c], {STATE_FRAC{1'b0}}};
        state_skew_nxt[c] = {i_fg_skew[c], {STATE_FRAC{1'b0}}};
      end
    end else if (loop_swap) begin
      act_off_nxt    = round_off;
      act_gain_nxt   = round_gain;
      act_skew_nxt   = round_skew;
      state_off_nxt  = shd_off_r;
      state_gain_nxt = shd_gain_r;
      state_skew_nxt = shd_skew_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shd_off_r    <= '0;
      shd_gain_r   <= '0;
      shd_skew_r   <= '0;
      state_off_r  <= '0;
      state_gain_r <= '0;
      state_skew_r <= '0;
      act_off_r    <= '0;
      act_gain_r   <= '0;
      act_skew_r   <= '0;
      epoch_r      <= '0;
    end else begin
      shd_off_r    <= shd_off_nxt;
      shd_gain_r   <= shd_gain_nxt;
      shd_skew_r   <= shd_skew_nxt;
      state_off_r  <= state_off_nxt;
      state_gain_r <= state_gain_nxt;
      state_skew_r <= state_skew_nxt;
      act_off_r    <= act_off_nxt;
      act_gain_r   <= act_gain_nxt;
      act_skew_r   <= act_skew_nxt;
      if (apply_swap || loop_swap) begin
        epoch_r <= epoch_r + 1'b1;
      end
    end
  end

  // outputs
  assign o_tag.valid      = i_valid;
  assign o_tag.wstart     = wstart_r;
  assign o_tag.bypass     = (i_mode == MODE_BYPASS);
  assign o_tag.apply      = apply_swap;
  assign o_tag.tracking   = tracking;
  assign o_tag.restart    = apply_swap | (loop_swap & result_restart_r);
  assign o_win_log2       = win_log2_r;
  assign o_act_off        = act_off_r;
  assign o_act_gain       = act_gain_r;
  assign o_act_skew       = act_skew_r;
  assign o_state_off      = state_off_r;
  assign o_state_gain     = state_gain_r;
  assign o_state_skew     = state_skew_r;
  assign o_epoch          = epoch_r;
  assign o_apply_pending  = apply_pending_r;
  assign o_result_pending = result_pending_r;

`ifndef SYNTHESIS
  // window spacing reference
  logic [CNT_W:0] gap_r;
  logic [CNT_W:0] length;
  logic           first_r;
  logic           win_log2_in_range;
  logic           bank_hold;
  logic           swap;

  assign length = (CNT_W + 1)'(1) << (int'(win_log2_r) + CH_W - 4);
  assign win_log2_in_range = (i_win_log2 >= WIN_LOG2_W'(WIN_LOG2_MIN))
      && (i_win_log2 <= WIN_LOG2_W'(WIN_LOG2_MAX));
  assign bank_hold = (act_off_nxt == act_off_r) && (act_gain_nxt == act_gain_r)
      && (act_skew_nxt == act_skew_r) && (state_off_nxt == state_off_r)
      && (state_gain_nxt == state_gain_r) && (state_skew_nxt == state_skew_r);
  assign swap = apply_swap | loop_swap;

  // the engine writes every channel of the shadow before it is done
  logic [NUM_CH-1:0] written_r;
  logic [NUM_CH-1:0] written;

  always_comb begin
    written = i_loop_start ? '0 : written_r;
    if (i_shd_we) begin
      written[i_shd_ch] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      written_r <= written;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r   <= '0;
      first_r <= 1'b1;
    end else begin
      gap_r <= wstart_r ? (CNT_W + 1)'(1) : gap_r + 1'b1;
      if (wstart_r) begin
        first_r <= 1'b0;
      end
    end
  end

  a_count_zero_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wstart_r == (count_r == '0));

  a_window_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !first_r |-> (wstart_r == (gap_r == length)) && (gap_r <= length));

  a_win_log2_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wstart_r |-> win_log2_in_range);

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mode != 2'd3);

  a_bank_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wstart_r |-> bank_hold);

  a_epoch_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |=> epoch_r == $past(epoch_r) + 1);

  a_epoch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swap |=> epoch_r == $past(epoch_r));

  a_swap_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(apply_swap && loop_swap));

  a_apply_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apply_swap && !i_apply && !i_loop_done |=> !apply_pending_r && !result_pending_r);

  a_shadow_write_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shd_we |-> busy_r || i_loop_start);

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_done |-> busy_r);

  a_done_all_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_done |-> &written);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_start |-> !busy_r);
`endif

endmodule
