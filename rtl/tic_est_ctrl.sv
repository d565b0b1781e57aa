module tic_est_ctrl
  import tic_pkg::*;
#(
    parameter  int NUM_CH         = 8,
    parameter  int COMPLETE_SLOTS = EST_COMPLETE_SLOTS,
    localparam int MODES          = NUM_CH / 2,
    localparam int MODE_W         = $clog2(MODES),
    localparam int SUMS           = 7,
    localparam int BLK_SUM_W      = 56,
    localparam int EXP_W          = 5,
    localparam int EST_LOG2_W     = 4,
    localparam int CAP_ADDR_W     = 5,
    localparam int EST_CNT_W      = 16,
    localparam int DROP_W         = 32
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_wstart,
    input  logic          [     LANES-1:0][ S_W-1:0]                i_s,
    input  logic                                                    i_accept,
    input  logic                                                    i_bypass,
    input  logic                                                    i_ovr,
    input  logic                                                    i_quiet,
    input  logic                                                    i_restart,
    input  logic                                                    i_blk_verdict_valid,
    input  logic                                                    i_blk_pass,
    input  logic                                                    i_verdict_valid,
    input  logic                                                    i_eligible,
    input  logic          [EST_LOG2_W-1:0]                          i_est_log2,
    input  logic          [EST_LOG2_W-1:0]                          i_est_cold_log2,
    input  logic                                                    i_cold,
    output logic                                                    o_cap_we,
    output logic          [CAP_ADDR_W-1:0]                          o_cap_addr,
    output logic          [     LANES-1:0][ S_W-1:0]                o_cap_data,
    output logic                                                    o_fft_start,
    input  logic                                                    i_fft_busy,
    output logic                                                    o_xspec_wr_buf,
    output logic                                                    o_xspec_start,
    output logic                                                    o_xspec_rd_buf,
    input  logic                                                    i_xspec_busy,
    input  logic                                                    i_xspec_done,
    input  logic          [     MODES-1:0][SUMS-1:0][BLK_SUM_W-1:0] i_xspec_sum,
    input  logic          [     EXP_W-1:0]                          i_xspec_exp,
    input  est_beat_blk_t                                           i_xspec_beat,
    output logic                                                    o_p_add,
    output logic                                                    o_form,
    input  logic                                                    i_forming,
    input  logic                                                    i_rd_en,
    input  logic          [    MODE_W-1:0]                          i_rd_mode,
    input  est_sum_e                                                i_rd_sel,
    output logic          [ EST_SUM_W-1:0]                          o_rd_data,
    output logic                                                    o_epoch_end,
    output logic          [ EST_CNT_W-1:0]                          o_epoch_count,
    output logic          [ EST_CNT_W-1:0]                          o_used,
    output logic          [    DROP_W-1:0]                          o_drop,
    output logic                                                    o_sat
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam int COUNT_W = EST_PERIOD_LOG2;
  localparam int PERIOD_W = 2;
  localparam int ENTRIES = 1 << PERIOD_W;
  localparam int SLOT_W = COUNT_W + PERIOD_W;
  localparam int PERIOD_SLOTS = 1 << COUNT_W;
  localparam int CAP_WORDS = 1 << CAP_ADDR_W;
  localparam int SUB_WORDS = 1 << SUB_WORDS_LOG2;
  localparam int QUAL_LOG2 = BLOCK_LOG2 + CH_W - LANE_W;
  localparam int QUAL_WORDS = 1 << QUAL_LOG2;
  localparam int CAP_LAST = EST_CAPTURE_COUNT + EST_OFFSET_STEP * ((1 << EST_OFFSET_BITS) - 1);
  localparam int COMPLETE_PERIODS = COMPLETE_SLOTS >> COUNT_W;
  localparam int COMPLETE_COUNT = COMPLETE_SLOTS % PERIOD_SLOTS;
  localparam int FIRST_BLOCKS = 16;

  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end
  if (COMPLETE_PERIODS != 2 || CAP_LAST + COMPLETE_COUNT >= PERIOD_SLOTS) begin : g_bad_complete
    $error("COMPLETE_SLOTS must put every completion in the second period after its capture");
  end
  localparam bit CAPTURE_OK = EST_CAPTURE_COUNT % SUB_WORDS == 0
      && EST_OFFSET_STEP % SUB_WORDS == 0 && CAP_LAST + CAP_WORDS <= PERIOD_SLOTS;

  if (!CAPTURE_OK) begin : g_bad_capture
    $error("capture slots must start a sub-block and keep the capture in a period");
  end

  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [EST_LFSR_W-1:0] lfsr_t;

  function automatic lfsr_t lfsr_advance(input lfsr_t lf);
    lfsr_t next;
    next = lf;
    for (int i = 0; i < EST_LFSR_STEPS; i++) begin
      next = (next >> 1) ^ (next[0] ? EST_LFSR_TAPS : '0);
    end
    return next;
  endfunction

  // a capture that would cross its qualifier block starts at the last sub-block inside it
  function automatic count_t capture_slot(input logic [EST_OFFSET_BITS-1:0] step);
    count_t offset;
    count_t last;
    offset = count_t'(EST_CAPTURE_COUNT) + count_t'(EST_OFFSET_STEP) * count_t'(step);
    last   = (offset & ~count_t'(QUAL_WORDS - 1)) + count_t'(QUAL_WORDS - CAP_WORDS);
    return (offset < last) ? offset : last;
  endfunction

  // slot counter from the first window start after reset, and the period of the counter
  logic                 started_r;
  logic                 live;
  logic    [SLOT_W-1:0] slot_r;
  logic    [SLOT_W-1:0] slot;
  count_t               count;
  period_t              period;
  logic                 wrap;

  assign live   = started_r | i_wstart;
  assign slot   = started_r ? slot_r + 1'b1 : '0;
  assign count  = slot[COUNT_W-1:0];
  assign period = slot[SLOT_W-1:COUNT_W];
  assign wrap   = started_r & (count == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      slot_r    <= '0;
    end else if (live) begin
      started_r <= 1'b1;
      slot_r    <= slot;
    end
  end

  // capture slot of this period, and the pass and completion slots of the blocks captured one
  // and two periods ago, all moved on at the wrap
  lfsr_t  lfsr_r;
  lfsr_t  lfsr_next;
  count_t cap_count_r;
  count_t pass_count_r;
  count_t done_count_r;

  assign lfsr_next = lfsr_advance(lfsr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r       <= EST_LFSR_SEED;
      cap_count_r  <= capture_slot(EST_LFSR_SEED[EST_OFFSET_BITS-1:0]);
      // stale in the wrap slot until loaded, so they must not start at count 0
      pass_count_r <= '1;
      done_count_r <= '1;
    end else if (wrap) begin
      lfsr_r       <= lfsr_next;
      cap_count_r  <= capture_slot(lfsr_next[EST_OFFSET_BITS-1:0]);
      pass_count_r <= cap_count_r;
      done_count_r <= pass_count_r + count_t'(COMPLETE_COUNT);
    end
  end

  // pauses while weights are formed
  logic form_req_r;
  logic paused;

  assign paused = form_req_r | o_form | i_forming;

  // slot events
  logic    word_ok;
  logic    cap_slot;
  logic    pass_slot;
  logic    cap_start;
  logic    cap_on;
  logic    cap_on_r;
  logic    cap_last;
  logic    qual_last;
  logic    complete_slot;
  logic    window_end;
  logic    restart;
  logic    epoch_end;
  period_t pass_ent;
  period_t done_ent;

  assign word_ok       = i_accept & ~i_bypass & ~i_ovr & ~i_quiet;
  assign cap_slot      = live & (count == cap_count_r);
  assign pass_slot     = live & (count == pass_count_r);
  assign complete_slot = live & (count == done_count_r);
  assign cap_start     = cap_slot & ~paused & ~epoch_end;
  assign cap_on        = cap_start | (cap_on_r & ~cap_last);
  assign qual_last     = live & (count[QUAL_LOG2-1:0] == '1);
  assign window_end    = i_wstart & started_r;
  assign restart       = i_restart & live;
  assign pass_ent      = period - period_t'(1);
  assign done_ent      = period - period_t'(COMPLETE_PERIODS);

  // capture, and the transform into the spectrum buffer of the capture's period
  logic [CAP_ADDR_W-1:0] cap_word_r;
  logic [CAP_ADDR_W-1:0] cap_word;
  logic                  fft_go;

  assign cap_last = cap_word_r == '1;
  assign cap_word = cap_start ? '0 : cap_word_r + 1'b1;
  assign fft_go   = live & cap_on_r & cap_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_on_r       <= 1'b0;
      cap_word_r     <= '0;
      o_cap_we       <= 1'b0;
      o_fft_start    <= 1'b0;
      o_xspec_wr_buf <= 1'b0;
    end else begin
      cap_on_r    <= live & cap_on;
      o_cap_we    <= live & cap_on;
      o_fft_start <= fft_go;
      if (cap_on) begin
        cap_word_r <= cap_word;
      end
      if (fft_go) begin
        o_xspec_wr_buf <= period[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_cap_addr <= cap_word;
    o_cap_data <= i_s;
  end

  // blocks in flight, one entry per period of capture
  logic [ENTRIES-1:0] ent_valid_r;
  logic [ENTRIES-1:0] ent_bad_r;
  logic [ENTRIES-1:0] ent_judged_r;
  logic [ENTRIES-1:0] ent_blind_r;
  logic [ENTRIES-1:0] ent_passed_r;
  logic [ENTRIES-1:0] ent_restart_r;
  logic [ENTRIES-1:0] ent_epoch_r;

  // qualifier block of the capture, judged by the first block verdict after its last word
  logic    qual_wait_r;
  logic    qual_ended_r;
  period_t qual_ent_r;
  logic    qual_verdict;

  assign qual_verdict = qual_ended_r & i_blk_verdict_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qual_wait_r  <= 1'b0;
      qual_ended_r <= 1'b0;
      qual_ent_r   <= '0;
    end else if (cap_start) begin
      qual_wait_r  <= 1'b1;
      qual_ended_r <= 1'b0;
      qual_ent_r   <= period;
    end else if (qual_verdict) begin
      qual_wait_r  <= 1'b0;
      qual_ended_r <= 1'b0;
    end else if (qual_wait_r && qual_last) begin
      qual_ended_r <= 1'b1;
    end
  end

  // cross-spectral pass of the block captured one period earlier, decided at its capture count
  // and started two slots later
  logic    pass_start;
  logic    pass_go_r;
  logic    pass_run_r;
  period_t pass_ent_r;
  logic    form_go;

  assign pass_start = pass_slot & ent_valid_r[pass_ent] & ~paused & ~epoch_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_run_r     <= 1'b0;
      pass_ent_r     <= '0;
      pass_go_r      <= 1'b0;
      o_xspec_start  <= 1'b0;
      o_xspec_rd_buf <= 1'b0;
      o_p_add        <= 1'b0;
    end else begin
      pass_go_r     <= pass_start;
      o_xspec_start <= pass_go_r;
      if (pass_go_r) begin
        o_xspec_rd_buf <= pass_ent_r[0];
      end
      if (pass_start) begin
        pass_run_r <= 1'b1;
        pass_ent_r <= pass_ent;
        o_p_add    <= ~ent_bad_r[pass_ent] & ent_judged_r[pass_ent] & ~ent_blind_r[pass_ent];
      end else if (i_xspec_done) begin
        pass_run_r <= 1'b0;
      end
    end
  end

  // completion
  logic complete;
  logic used;
  logic first_r;
  logic verdict_due_r;

  assign complete = complete_slot & ent_valid_r[done_ent];
  assign used = complete & ~ent_bad_r[done_ent] & ent_judged_r[done_ent] & ~ent_blind_r[done_ent]
      & ent_passed_r[done_ent] & ~ent_restart_r[done_ent] & ~ent_epoch_r[done_ent]
      & ~verdict_due_r & ~window_end & ~restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r   <= '0;
      ent_bad_r     <= '0;
      ent_judged_r  <= '0;
      ent_blind_r   <= '0;
      ent_passed_r  <= '0;
      ent_restart_r <= '0;
      ent_epoch_r   <= '0;
    end else begin
      if (complete) begin
        ent_valid_r[done_ent] <= 1'b0;
      end
      if (restart) begin
        ent_restart_r <= '1;
      end
      if (live && cap_on && !cap_start) begin
        ent_bad_r[period] <= ent_bad_r[period] | ~word_ok;
      end
      if (qual_verdict) begin
        ent_judged_r[qual_ent_r] <= 1'b1;
        ent_blind_r[qual_ent_r]  <= ~i_blk_pass;
      end
      if (i_xspec_done) begin
        ent_passed_r[pass_ent_r] <= 1'b1;
      end

      // the first word of a window with a new set is already under that set
      if (cap_start) begin
        ent_valid_r[period]   <= 1'b1;
        ent_bad_r[period]     <= ~word_ok;
        ent_judged_r[period]  <= 1'b0;
        ent_blind_r[period]   <= 1'b0;
        ent_passed_r[period]  <= 1'b0;
        ent_restart_r[period] <= 1'b0;
        ent_epoch_r[period]   <= 1'b0;
      end
      if (epoch_end || form_go) begin
        ent_epoch_r <= '1;
      end
    end
  end

  // window state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_due_r <= 1'b0;
    end else if (window_end) begin
      verdict_due_r <= 1'b1;
    end else if (i_verdict_valid) begin
      verdict_due_r <= 1'b0;
    end
  end

  // epochs
  logic [ EST_CNT_W-1:0] win_cnt_r;
  logic [ EST_CNT_W-1:0] epoch_cnt_r;
  logic [ EST_CNT_W-1:0] epoch_base;
  logic [   EST_CNT_W:0] epoch_after;
  logic [ EST_CNT_W-1:0] first_cnt_r;
  logic                  clear_pending_r;
  logic [EST_LOG2_W-1:0] end_log2;
  logic                  full;
  logic                  first_end;

  assign epoch_base  = clear_pending_r ? '0 : epoch_cnt_r;
  assign epoch_after = (EST_CNT_W + 1)'(epoch_base) + (EST_CNT_W + 1)'(win_cnt_r);
  assign end_log2    = i_cold ? i_est_cold_log2 : i_est_log2;
  assign full        = (epoch_after >> end_log2) != '0;
  assign first_end   = first_r & (first_cnt_r >= EST_CNT_W'(FIRST_BLOCKS));
  assign o_epoch_end = i_verdict_valid & i_eligible & ~first_r & full;
  assign epoch_end   = (i_verdict_valid & first_end) | o_epoch_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r         <= 1'b1;
      first_cnt_r     <= '0;
      win_cnt_r       <= '0;
      epoch_cnt_r     <= '0;
      clear_pending_r <= 1'b0;
      o_epoch_count   <= '0;
    end else begin
      // every block added to P counts, the first epoch ends at a verdict from the 16th
      if (i_xspec_done && o_p_add && first_r && first_cnt_r != '1) begin
        first_cnt_r <= first_cnt_r + 1'b1;
      end
      if (used && !first_r && win_cnt_r != '1) begin
        win_cnt_r <= win_cnt_r + 1'b1;
      end

      if (restart) begin
        win_cnt_r       <= '0;
        epoch_cnt_r     <= '0;
        clear_pending_r <= 1'b0;
      end else if (i_verdict_valid) begin
        win_cnt_r       <= '0;
        clear_pending_r <= o_epoch_end;
        if (i_eligible) begin
          epoch_cnt_r <= epoch_after[EST_CNT_W] ? '1 : epoch_after[EST_CNT_W-1:0];
        end else begin
          epoch_cnt_r <= epoch_base;
        end
      end

      if (i_verdict_valid && first_end) begin
        first_r <= 1'b0;
      end
      if (epoch_end) begin
        o_epoch_count <= o_epoch_count + 1'b1;
      end
    end
  end

  // weight forming, once no pass runs
  assign form_go = form_req_r & ~i_xspec_busy & ~pass_run_r & ~i_forming & ~o_form;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      form_req_r <= 1'b0;
      o_form     <= 1'b0;
    end else begin
      o_form <= form_go;
      if (epoch_end) begin
        form_req_r <= 1'b1;
      end else if (form_go) begin
        form_req_r <= 1'b0;
      end
    end
  end

  // counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop <= '0;
    end else if (complete && !used && o_drop != '1) begin
      o_drop <= o_drop + 1'b1;
    end
  end

  assign o_used = first_r ? first_cnt_r : epoch_cnt_r;

  // window and epoch sums, with the beat sums
  logic fold_busy;

  tic_est_ctrl_sums #(
      .NUM_CH(NUM_CH)
  ) u_sums (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_hold       (i_xspec_done),
      .i_blk_sum    (i_xspec_sum),
      .i_blk_exp    (i_xspec_exp),
      .i_blk_beat   (i_xspec_beat),
      .i_fold       (used & ~first_r),
      .i_verdict    (i_verdict_valid),
      .i_eligible   (i_eligible),
      .i_epoch_end  (epoch_end),
      .i_epoch_clear(clear_pending_r),
      .i_restart    (restart),
      .i_rd_en      (i_rd_en),
      .i_rd_mode    (i_rd_mode),
      .i_rd_sel     (i_rd_sel),
      .o_rd_data    (o_rd_data),
      .o_fold_busy  (fold_busy),
      .o_sat        (o_sat)
  );

`ifndef SYNTHESIS
  a_qual_ended_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qual_ended_r |-> qual_wait_r);

  // gain and skew set, counted at every restart, and the set of each block's capture
  int      set_r;
  int      ent_set_r  [ENTRIES];
  period_t held_ent_r;

  // slots since the first window start, and the slot of each block's capture start
  longint  slots_r;
  longint  slot_now;
  longint  ent_cap_r  [ENTRIES];

  assign slot_now = started_r ? slots_r + 1 : 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r      <= 0;
      ent_set_r  <= '{default: 0};
      held_ent_r <= '0;
      slots_r    <= 0;
      ent_cap_r  <= '{default: 0};
    end else begin
      if (restart) begin
        set_r <= set_r + 1;
      end
      if (cap_start) begin
        ent_set_r[period] <= restart ? set_r + 1 : set_r;
        ent_cap_r[period] <= slot_now;
      end
      if (i_xspec_done) begin
        held_ent_r <= pass_ent_r;
      end
      if (live) begin
        slots_r <= slot_now;
      end
    end
  end

  a_capture_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_slot |-> int'(count) % SUB_WORDS == 0
      && int'(count) >= EST_CAPTURE_COUNT && int'(count) <= CAP_LAST
      && int'(count) >> QUAL_LOG2 == (int'(count) + CAP_WORDS - 1) >> QUAL_LOG2);

  a_pass_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_start |-> slot_now == ent_cap_r[pass_ent] + longint'(PERIOD_SLOTS));

  a_complete_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    complete |-> slot_now == ent_cap_r[done_ent] + longint'(COMPLETE_SLOTS));

  a_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_start |-> !i_forming && !form_req_r);

  a_fold_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used |-> ent_set_r[done_ent] == set_r && !restart);

  a_fold_held_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used |-> held_ent_r == done_ent);

  a_fft_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_start |-> !i_fft_busy);

  // no capture and no pass is refused for a busy engine outside the pause for the weights
  a_capture_engines_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_we |-> !i_fft_busy);

  a_pass_engine_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_slot && ent_valid_r[pass_ent] && !paused |-> !i_xspec_busy && !pass_run_r);

  // a transform that runs at a pass start is the next block's, into the other buffer
  a_pass_after_transform :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xspec_start |-> !i_xspec_busy && (!i_fft_busy || o_xspec_rd_buf != o_xspec_wr_buf));

  a_pass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_start |-> !i_xspec_busy && !pass_run_r);

  a_pass_judged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> ent_judged_r[pass_ent]);

  a_done_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xspec_done |-> pass_run_r);

  a_form_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_form |-> !i_xspec_busy && !i_forming && !pass_run_r);

  a_no_epoch_in_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_end |-> !paused);

  a_judged_at_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> ent_judged_r[done_ent]);

  a_unpassed_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    complete && !ent_passed_r[done_ent] |-> ent_epoch_r[done_ent]);

  a_window_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |-> count == '0);

  a_verdict_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> verdict_due_r && !window_end);

  a_restart_at_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> i_wstart);

  a_epoch_end_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_end |-> i_verdict_valid);

  a_fold_before_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used |-> !fold_busy);
`endif

endmodule
