module tic_stats
  import tic_pkg::*;
#(
    parameter  int NUM_CH = 8,
    localparam int MODES  = NUM_CH / 2,
    localparam int MODE_W = MODES > 1 ? $clog2(MODES) : 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic          [      LANES-1:0][     S_W-1:0] i_s,
    input  word_tag_t                                     i_tag,
    input  logic          [ WIN_LOG2_W-1:0]               i_win_log2,
    input  logic                                          i_accept,
    input  logic                                          i_gate_invalid,
    input  logic                                          i_quiet,
    output logic                                          o_blk_done,
    output logic          [     NUM_CH-1:0][BLK_S1_W-1:0] o_blk_s1,
    output logic          [     NUM_CH-1:0][BLK_S1_W-1:0] o_blk_alt,
    output logic          [     NUM_CH-1:0][BLK_S2_W-1:0] o_blk_s2,
    output logic          [     NUM_CH-1:0][BLK_S2_W-1:0] o_blk_x,
    output logic          [  BLK_CNT_W-1:0]               o_blk_cnt,
    output logic                                          o_blk_ovr,
    input  logic          [      LANES-1:0]               i_ovr,
    input  logic                                          i_blk_verdict_valid,
    input  logic                                          i_blk_pass,
    output logic                                          o_snap_valid,
    output logic          [     NUM_CH-1:0][   ACC_W-1:0] o_snap_s1,
    output logic          [     NUM_CH-1:0][   ACC_W-1:0] o_snap_alt,
    output logic          [     NUM_CH-1:0][   ACC_W-1:0] o_snap_s2,
    output logic          [     NUM_CH-1:0][   ACC_W-1:0] o_snap_x,
    output logic          [ WORD_CNT_W-1:0]               o_snap_cnt,
    output logic          [ WORD_CNT_W-1:0]               o_snap_gated,
    output logic          [ WIN_LOG2_W-1:0]               o_snap_win_log2,
    output logic                                          o_snap_sat,
    output logic                                          o_snap_bypass,
    output logic                                          o_snap_apply,
    output logic                                          o_snap_tracking,
    output logic          [           31:0]               o_win_count,
    output logic                                          o_acc_sat,
    input  logic                                          i_verdict_valid,
    input  logic                                          i_eligible,
    input  logic          [            3:0]               i_est_log2,
    input  logic          [            3:0]               i_est_cold_log2,
    input  logic          [            4:0]               i_floor_log2,
    input  logic                                          i_cold,
    input  logic                                          i_sum_rd,
    input  logic          [     MODE_W-1:0]               i_sum_mode,
    input  est_sum_e                                      i_sum_sel,
    output logic          [  EST_SUM_W-1:0]               o_sum_data,
    output logic                                          o_epoch_end,
    output logic          [EST_EPOCH_W-1:0]               o_est_epoch,
    output logic          [ EST_USED_W-1:0]               o_est_used,
    output logic          [ EST_DROP_W-1:0]               o_est_drop,
    output logic                                          o_est_sat,
    output est_beat_ctx_t                                 o_beat
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam int BLK_WORDS_LOG2 = BLOCK_LOG2 + CH_W - LANE_W;
  localparam int BLK_WORDS = 1 << BLK_WORDS_LOG2;

  // overranged words a block can hold and still pass, the count stops one above
  localparam int OVR_LIMIT = BLK_WORDS >> OVR_BLOCK_SHIFT;
  localparam int OVR_CNT_W = $clog2(OVR_LIMIT + 2);

  // channel tree depth and lanes left after its first level
  localparam int TREE_LEVELS = 2;
  localparam int CTL_STAGES = TREE_LEVELS + 2;
  localparam int PAIR_N = (NUM_CH > LANES / 2) ? NUM_CH : LANES / 2;

  // per-word sums of one channel, grown by one bit per tree level
  localparam int ALT_W = S_W + 1;
  localparam int PROD_W = 2 * S_W;
  localparam int WS1_W = S_W + TREE_LEVELS;
  localparam int WALT_W = ALT_W + TREE_LEVELS;
  localparam int WPROD_W = PROD_W + TREE_LEVELS;

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  typedef logic signed [S_W-1:0] s_t;

  typedef struct packed {
    logic signed [WS1_W-1:0]   s1;
    logic signed [WALT_W-1:0]  alt;
    logic signed [WPROD_W-1:0] s2;
    logic signed [WPROD_W-1:0] x;
  } word_sums_t;

  typedef struct packed {
    logic accept;
    logic ovr;
    logic blk_first;
    logic blk_last;
    logic win_first;
  } word_ctl_t;

  typedef struct packed {
    logic signed [BLK_S1_W-1:0] s1;
    logic signed [BLK_S1_W-1:0] alt;
    logic signed [BLK_S2_W-1:0] s2;
    logic signed [BLK_S2_W-1:0] x;
  } blk_sums_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] s1;
    logic signed [ACC_W-1:0] alt;
    logic signed [ACC_W-1:0] s2;
    logic signed [ACC_W-1:0] x;
  } win_sums_t;


  function automatic word_sums_t add_sums(input word_sums_t a, input word_sums_t b);
    word_sums_t sum;
    sum.s1  = a.s1 + b.s1;
    sum.alt = a.alt + b.alt;
    sum.s2  = a.s2 + b.s2;
    sum.x   = a.x + b.x;
    return sum;
  endfunction

  function automatic logic [ACC_W:0] sat_add(input logic signed [ACC_W-1:0] acc,
                                             input logic signed [BLK_S2_W-1:0] blk);
    logic signed [ACC_W:0] sum;
    sum = {acc[ACC_W-1], acc} + (ACC_W + 1)'(blk);
    if (sum[ACC_W] != sum[ACC_W-1]) begin
      return {1'b1, sum[ACC_W] ? ACC_MIN : ACC_MAX};
    end
    return {1'b0, sum[ACC_W-1:0]};
  endfunction

  // word w, with word w + 1 on the inputs
  logic      [         LANES-1:0][S_W-1:0] s_word_r;
  logic                                    ovr_any_r;
  word_tag_t                               tag_r;
  logic                                    in_window_r;
  logic      [BLK_WORDS_LOG2-1:0]          slot_r;
  logic                                    started;
  logic      [BLK_WORDS_LOG2-1:0]          slot;
  word_ctl_t                               ctl_word;

  always_ff @(posedge i_clk) begin
    s_word_r  <= i_s;
    ovr_any_r <= |i_ovr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r       <= '0;
      in_window_r <= 1'b0;
      slot_r      <= '0;
    end else begin
      tag_r       <= i_tag;
      in_window_r <= started;
      slot_r      <= slot;
    end
  end

  assign started = in_window_r | tag_r.wstart;
  assign slot = tag_r.wstart ? '0 : slot_r + 1'b1;

  always_comb begin
    ctl_word.accept    = started & i_accept;
    ctl_word.ovr       = started & tag_r.valid & ovr_any_r;
    ctl_word.blk_first = started & (slot == '0);
    ctl_word.blk_last  = started & (slot == BLK_WORDS_LOG2'(BLK_WORDS - 1));
    ctl_word.win_first = tag_r.wstart;
  end

  // s of word w, paired with lane 0 of word w + 1 in s_word_r
  // the stage holds no logic, and it is kept so that the sums and the spectral path
  // stay on their documented timing
  s_t   s_r      [LANES];
  logic parity_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      s_r[l] <= s_word_r[l];
    end
    parity_r <= slot[0];
  end

  // squares, adjacent products and alternating sign
  word_sums_t lane_nxt[LANES];
  word_sums_t lane_r  [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_W:0] position;
      logic signed [WALT_W-1:0] s_wide;
      s_t right;
      position        = {parity_r, LANE_W'(l)};
      s_wide          = WALT_W'(s_r[l]);
      right           = (l == LANES - 1) ? s_word_r[0] : s_r[(l+1)%LANES];
      lane_nxt[l].s1  = WS1_W'(s_r[l]);
      lane_nxt[l].alt = position[CH_W] ? -s_wide : s_wide;
      lane_nxt[l].s2  = WPROD_W'(PROD_W'(s_r[l]) * PROD_W'(s_r[l]));
      lane_nxt[l].x   = WPROD_W'(PROD_W'(s_r[l]) * PROD_W'(right));
    end
  end

  always_ff @(posedge i_clk) begin
    lane_r <= lane_nxt;
  end

  // channel tree, lane l and lane l + n share a channel while n >= NUM_CH
  word_sums_t pair_r[PAIR_N];
  word_sums_t chan_r[NUM_CH];
  word_ctl_t  ctl_r   [CTL_STAGES];
  word_ctl_t  ctl_chan;

  if (PAIR_N < LANES) begin : g_pair_add
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < PAIR_N; i++) begin
        pair_r[i] <= add_sums(lane_r[i], lane_r[i+PAIR_N]);
      end
    end
  end else begin : g_pair_pass
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < PAIR_N; i++) begin
        pair_r[i] <= lane_r[i];
      end
    end
  end

  if (NUM_CH < PAIR_N) begin : g_chan_add
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < NUM_CH; i++) begin
        chan_r[i] <= add_sums(pair_r[i], pair_r[i+NUM_CH]);
      end
    end
  end else begin : g_chan_pass
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < NUM_CH; i++) begin
        chan_r[i] <= pair_r[i];
      end
    end
  end

  // control travels beside the sums, one register per stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r <= '{default: '0};
    end else begin
      ctl_r[0] <= ctl_word;
      for (int s = 1; s < CTL_STAGES; s++) begin
        ctl_r[s] <= ctl_r[s-1];
      end
    end
  end

  assign ctl_chan = ctl_r[CTL_STAGES-1];

  // block accumulation
  blk_sums_t                 blk_acc_r         [NUM_CH];
  blk_sums_t                 blk_acc_nxt       [NUM_CH];
  logic      [BLK_CNT_W-1:0] blk_cnt_r;
  logic      [BLK_CNT_W-1:0] blk_cnt_nxt;
  logic      [OVR_CNT_W-1:0] blk_ovr_cnt_r;
  logic      [OVR_CNT_W-1:0] blk_ovr_cnt_nxt;
  logic                      blk_win_first_r;
  logic                      blk_win_first_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      blk_sums_t base;
      blk_sums_t add;
      base    = ctl_chan.blk_first ? '0 : blk_acc_r[c];
      add.s1  = BLK_S1_W'(chan_r[c].s1);
      add.alt = BLK_S1_W'(chan_r[c].alt);
      add.s2  = BLK_S2_W'(chan_r[c].s2);
      add.x   = BLK_S2_W'(chan_r[c].x);
      if (!ctl_chan.accept) begin
        add = '0;
      end
      blk_acc_nxt[c].s1  = base.s1 + add.s1;
      blk_acc_nxt[c].alt = base.alt + add.alt;
      blk_acc_nxt[c].s2  = base.s2 + add.s2;
      blk_acc_nxt[c].x   = base.x + add.x;
    end
    blk_cnt_nxt     = (ctl_chan.blk_first ? '0 : blk_cnt_r) + BLK_CNT_W'(ctl_chan.accept);
    blk_ovr_cnt_nxt = ctl_chan.blk_first ? '0 : blk_ovr_cnt_r;
    if (ctl_chan.ovr && blk_ovr_cnt_nxt <= OVR_CNT_W'(OVR_LIMIT)) begin
      blk_ovr_cnt_nxt = blk_ovr_cnt_nxt + 1'b1;
    end
    blk_win_first_nxt = ctl_chan.blk_first ? ctl_chan.win_first : blk_win_first_r;
  end

  // three buffers per sum: accumulating, being judged, waiting for the next verdict
  blk_sums_t                 prev_r          [NUM_CH];
  logic      [BLK_CNT_W-1:0] prev_cnt_r;
  logic                      out_win_first_r;
  logic                      out_valid_r;
  logic                      prev_valid_r;
  logic                      blk_done_r;

  // reset only so that a gate-level run from unknown state stays known, because the
  // cell models keep "clear on the first word" unknown when the old sum is unknown
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        blk_acc_r[c] <= '0;
      end
    end else begin
      blk_acc_r <= blk_acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    blk_cnt_r       <= blk_cnt_nxt;
    blk_win_first_r <= blk_win_first_nxt;
    if (ctl_chan.blk_last) begin
      for (int c = 0; c < NUM_CH; c++) begin
        o_blk_s1[c]  <= blk_acc_nxt[c].s1;
        o_blk_alt[c] <= blk_acc_nxt[c].alt;
        o_blk_s2[c]  <= blk_acc_nxt[c].s2;
        o_blk_x[c]   <= blk_acc_nxt[c].x;
      end
      prev_cnt_r <= o_blk_cnt;
      o_blk_cnt  <= blk_cnt_nxt;
      o_blk_ovr  <= (blk_ovr_cnt_nxt > OVR_CNT_W'(OVR_LIMIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_ovr_cnt_r <= '0;
    end else begin
      blk_ovr_cnt_r <= blk_ovr_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_done_r      <= 1'b0;
      out_win_first_r <= 1'b0;
      out_valid_r     <= 1'b0;
      prev_valid_r    <= 1'b0;
    end else begin
      blk_done_r <= ctl_chan.blk_last;
      if (ctl_chan.blk_last) begin
        out_win_first_r <= blk_win_first_nxt;
        out_valid_r     <= 1'b1;
        prev_valid_r    <= out_valid_r;
      end
    end
  end

  assign o_blk_done = blk_done_r;

  // window bookkeeping on word w
  logic [WORD_CNT_W-1:0] win_gated_r;
  logic [WIN_LOG2_W-1:0] win_log2_r;
  logic                  win_bypass_r;
  logic                  closed_valid_r;
  logic [WORD_CNT_W-1:0] closed_gated_r;
  logic [WIN_LOG2_W-1:0] closed_win_log2_r;
  logic                  closed_bypass_r;
  logic                  closed_apply_r;
  logic                  closed_tracking_r;
  logic                  gate;
  logic                  snap_r;

  assign gate = started & i_gate_invalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_gated_r       <= '0;
      win_log2_r        <= '0;
      win_bypass_r      <= 1'b0;
      closed_valid_r    <= 1'b0;
      closed_gated_r    <= '0;
      closed_win_log2_r <= '0;
      closed_bypass_r   <= 1'b0;
      closed_apply_r    <= 1'b0;
      closed_tracking_r <= 1'b0;
    end else begin
      if (tag_r.wstart) begin
        win_gated_r  <= WORD_CNT_W'(gate);
        win_log2_r   <= i_win_log2;
        win_bypass_r <= tag_r.bypass;
      end else if (in_window_r) begin
        win_gated_r  <= win_gated_r + WORD_CNT_W'(gate);
        win_bypass_r <= win_bypass_r | tag_r.bypass;
      end

      if (tag_r.wstart && in_window_r) begin
        closed_valid_r    <= 1'b1;
        closed_gated_r    <= win_gated_r;
        closed_win_log2_r <= win_log2_r;
        closed_bypass_r   <= win_bypass_r;
        closed_apply_r    <= tag_r.apply;
        closed_tracking_r <= tag_r.tracking;
      end else if (snap_r) begin
        closed_valid_r <= 1'b0;
      end
    end
  end

  // fold sequencing, one channel per cycle for NUM_CH cycles after every block verdict
  logic            pass_blk_r;
  logic            pass_before_r;
  logic            fold_busy_r;
  logic            fold_add_r;
  logic [CH_W-1:0] fold_ch_r;
  logic            fold_last;
  logic            fold_sat_r;
  logic            fold_done_r;
  logic            snap_due_r;
  logic            win_fresh_r;
  logic            step_sat;

  assign fold_last = fold_busy_r & (fold_ch_r == CH_W'(NUM_CH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_blk_r    <= 1'b0;
      pass_before_r <= 1'b0;
      fold_busy_r   <= 1'b0;
      fold_add_r    <= 1'b0;
      fold_ch_r     <= '0;
      fold_sat_r    <= 1'b0;
      fold_done_r   <= 1'b0;
      snap_due_r    <= 1'b0;
      snap_r        <= 1'b0;
      win_fresh_r   <= 1'b1;
    end else begin
      if (i_blk_verdict_valid) begin
        pass_before_r <= pass_blk_r;
        pass_blk_r    <= i_blk_pass;
        fold_busy_r   <= 1'b1;
        fold_add_r    <= pass_before_r & pass_blk_r & i_blk_pass;
        fold_sat_r    <= 1'b0;
        snap_due_r    <= out_win_first_r & prev_valid_r;
      end else if (fold_busy_r) begin
        fold_busy_r <= !fold_last;
        fold_ch_r   <= fold_last ? '0 : fold_ch_r + 1'b1;
        fold_sat_r  <= fold_sat_r | step_sat;
      end
      fold_done_r <= fold_last;
      snap_r      <= fold_last & snap_due_r;

      // the window sums are cleared by the next fold, which passes every channel
      if (snap_r) begin
        win_fresh_r <= 1'b1;
      end else if (fold_last) begin
        win_fresh_r <= 1'b0;
      end
    end
  end

  // the held block turns with the window sums while a fold runs
  always_ff @(posedge i_clk) begin
    if (ctl_chan.blk_last) begin
      for (int c = 0; c < NUM_CH; c++) begin
        prev_r[c].s1  <= o_blk_s1[c];
        prev_r[c].alt <= o_blk_alt[c];
        prev_r[c].s2  <= o_blk_s2[c];
        prev_r[c].x   <= o_blk_x[c];
      end
    end else if (fold_busy_r) begin
      for (int c = 0; c < NUM_CH; c++) begin
        prev_r[c] <= prev_r[(c+1)%NUM_CH];
      end
    end
  end

  // one adder per sum on channel 0 of the turning window sums
  win_sums_t                  win_r     [NUM_CH];
  win_sums_t                  win_base;
  blk_sums_t                  fold_blk;
  win_sums_t                  win_next;
  logic      [WORD_CNT_W-1:0] win_cnt_r;
  logic                       win_sat_r;

  always_comb begin
    logic [ACC_W:0] s2_sum;
    logic [ACC_W:0] x_sum;
    win_base     = win_fresh_r ? '0 : win_r[0];
    fold_blk     = fold_add_r ? prev_r[0] : '0;
    s2_sum       = sat_add(win_base.s2, fold_blk.s2);
    x_sum        = sat_add(win_base.x, fold_blk.x);
    win_next.s1  = win_base.s1 + ACC_W'(fold_blk.s1);
    win_next.alt = win_base.alt + ACC_W'(fold_blk.alt);
    win_next.s2  = s2_sum[ACC_W-1:0];
    win_next.x   = x_sum[ACC_W-1:0];
    step_sat     = s2_sum[ACC_W] | x_sum[ACC_W];
  end

  // reset for the same reason as the block sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        win_r[c] <= '0;
      end
    end else if (fold_busy_r) begin
      for (int c = 0; c < NUM_CH - 1; c++) begin
        win_r[c] <= win_r[c+1];
      end
      win_r[NUM_CH-1] <= win_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_cnt_r <= '0;
      win_sat_r <= 1'b0;
    end else if (snap_r) begin
      win_cnt_r <= '0;
      win_sat_r <= 1'b0;
    end else if (fold_busy_r) begin
      if (fold_last && fold_add_r) begin
        win_cnt_r <= win_cnt_r + WORD_CNT_W'(prev_cnt_r);
      end
      win_sat_r <= win_sat_r | step_sat;
    end
  end

  // snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_valid    <= 1'b0;
      o_snap_s1       <= '0;
      o_snap_alt      <= '0;
      o_snap_s2       <= '0;
      o_snap_x        <= '0;
      o_snap_cnt      <= '0;
      o_snap_gated    <= '0;
      o_snap_win_log2 <= '0;
      o_snap_sat      <= 1'b0;
      o_snap_bypass   <= 1'b0;
      o_snap_apply    <= 1'b0;
      o_snap_tracking <= 1'b0;
      o_win_count     <= '0;
      o_acc_sat       <= 1'b0;
    end else begin
      o_snap_valid <= snap_r;
      o_acc_sat    <= fold_done_r & fold_sat_r;
      if (snap_r) begin
        for (int c = 0; c < NUM_CH; c++) begin
          o_snap_s1[c]  <= win_r[c].s1;
          o_snap_alt[c] <= win_r[c].alt;
          o_snap_s2[c]  <= win_r[c].s2;
          o_snap_x[c]   <= win_r[c].x;
        end
        o_snap_cnt      <= win_cnt_r;
        o_snap_gated    <= closed_gated_r;
        o_snap_win_log2 <= closed_win_log2_r;
        o_snap_sat      <= win_sat_r;
        o_snap_bypass   <= closed_bypass_r;
        o_snap_apply    <= closed_apply_r;
        o_snap_tracking <= closed_tracking_r;
        o_win_count     <= o_win_count + 1'b1;
      end
    end
  end

  // spectral path, fed from the s stage with the word control one register later
  localparam int BLK_SUM_W = 56;

  logic                      est_wstart_r;
  logic                      est_accept_r;
  logic                      est_bypass_r;
  logic                      est_ovr_r;
  logic                      est_quiet_r;
  logic                      est_restart_r;
  logic [LANES-1:0][S_W-1:0] est_s;

  // a tone-gated word does not drop a capture, because the masked bins and the block verdict
  // already keep a tone out of the estimate. A word of a quiet sub-block does, because a burst
  // edge inside the capture would spread the tone over every bin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_wstart_r  <= 1'b0;
      est_accept_r  <= 1'b0;
      est_bypass_r  <= 1'b0;
      est_ovr_r     <= 1'b0;
      est_quiet_r   <= 1'b0;
      est_restart_r <= 1'b0;
    end else begin
      est_wstart_r  <= tag_r.wstart;
      est_accept_r  <= started & ~i_gate_invalid;
      est_bypass_r  <= tag_r.bypass;
      est_ovr_r     <= ctl_word.ovr;
      est_quiet_r   <= started & i_quiet;
      est_restart_r <= tag_r.wstart & tag_r.restart;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      est_s[l] = s_r[l];
    end
  end

  logic                                                            cap_we;
  logic          [EST_WORDS_LOG2-1:0]                              cap_addr;
  logic          [         LANES-1:0][     S_W-1:0]                cap_data;
  logic                                                            fft_start;
  logic                                                            fft_busy;
  logic                                                            row_valid;
  logic          [ EST_ROW_IDX_W-1:0]                              row_idx;
  est_cplx_t     [        NUM_CH-1:0]                              row;
  logic          [     EST_EXP_W-1:0]                              row_exp;
  logic                                                            xspec_wr_buf;
  logic                                                            xspec_rd_buf;
  logic                                                            xspec_start;
  logic                                                            xspec_busy;
  logic                                                            xspec_done;
  est_blk_sums_t [         MODES-1:0]                              xspec_sum;
  logic          [         MODES-1:0][EST_SUMS-1:0][BLK_SUM_W-1:0] xspec_sum_wide;
  logic          [     EST_EXP_W-1:0]                              xspec_exp;
  logic                                                            q_valid;
  logic          [ EST_ROW_IDX_W-1:0]                              q_row;
  logic          [$clog2(NUM_CH)-1:0]                              q_pos;
  logic                                                            q_last;
  logic          [              29:0]                              q_power;
  logic          [     EST_EXP_W-1:0]                              q_exp;
  logic                                                            p_add;
  logic                                                            form;
  logic                                                            forming;
  logic                                                            r_we;
  logic          [ EST_ROW_IDX_W-1:0]                              r_row;
  logic          [        NUM_CH-1:0][        15:0]                r_data;
  est_beat_ctx_t                                                   beat_ctx;
  est_beat_blk_t                                                   xspec_beat;

  tic_est_ctrl #(
      .NUM_CH(NUM_CH)
  ) u_est_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wstart           (est_wstart_r),
      .i_s                (est_s),
      .i_accept           (est_accept_r),
      .i_bypass           (est_bypass_r),
      .i_ovr              (est_ovr_r),
      .i_quiet            (est_quiet_r),
      .i_restart          (est_restart_r),
      .i_blk_verdict_valid(i_blk_verdict_valid),
      .i_blk_pass         (i_blk_pass),
      .i_verdict_valid    (i_verdict_valid),
      .i_eligible         (i_eligible),
      .i_est_log2         (i_est_log2),
      .i_est_cold_log2    (i_est_cold_log2),
      .i_cold             (i_cold),
      .o_cap_we           (cap_we),
      .o_cap_addr         (cap_addr),
      .o_cap_data         (cap_data),
      .o_fft_start        (fft_start),
      .i_fft_busy         (fft_busy),
      .o_xspec_wr_buf     (xspec_wr_buf),
      .o_xspec_start      (xspec_start),
      .o_xspec_rd_buf     (xspec_rd_buf),
      .i_xspec_busy       (xspec_busy),
      .i_xspec_done       (xspec_done),
      .i_xspec_sum        (xspec_sum_wide),
      .i_xspec_exp        (xspec_exp),
      .i_xspec_beat       (xspec_beat),
      .o_p_add            (p_add),
      .o_form             (form),
      .i_forming          (forming),
      .i_rd_en            (i_sum_rd),
      .i_rd_mode          (i_sum_mode),
      .i_rd_sel           (i_sum_sel),
      .o_rd_data          (o_sum_data),
      .o_epoch_end        (o_epoch_end),
      .o_epoch_count      (o_est_epoch),
      .o_used             (o_est_used),
      .o_drop             (o_est_drop),
      .o_sat              (o_est_sat)
  );

  tic_est_fft #(
      .NUM_CH(NUM_CH)
  ) u_est_fft (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cap_we   (cap_we),
      .i_cap_addr (cap_addr),
      .i_cap_data (cap_data),
      .i_start    (fft_start),
      .o_busy     (fft_busy),
      .o_row_valid(row_valid),
      .o_row_idx  (row_idx),
      .o_row      (row),
      .o_row_exp  (row_exp)
  );

  tic_est_xspec #(
      .NUM_CH(NUM_CH)
  ) u_est_xspec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_row_valid(row_valid),
      .i_row_idx  (row_idx),
      .i_row      (row),
      .i_row_exp  (row_exp),
      .i_wr_buf   (xspec_wr_buf),
      .i_start    (xspec_start),
      .i_rd_buf   (xspec_rd_buf),
      .i_r_we     (r_we),
      .i_r_row    (r_row),
      .i_r_data   (r_data),
      .i_beat     (beat_ctx),
      .o_busy     (xspec_busy),
      .o_q_valid  (q_valid),
      .o_q_row    (q_row),
      .o_q_pos    (q_pos),
      .o_q_last   (q_last),
      .o_q        (q_power),
      .o_q_exp    (q_exp),
      .o_done     (xspec_done),
      .o_sum      (xspec_sum),
      .o_exp      (xspec_exp),
      .o_beat     (xspec_beat)
  );

  // block sums in the order of the epoch sums, each sign-extended
  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      xspec_sum_wide[m][SUM_URE] = BLK_SUM_W'(xspec_sum[m].u_re);
      xspec_sum_wide[m][SUM_UIM] = BLK_SUM_W'(xspec_sum[m].u_im);
      xspec_sum_wide[m][SUM_VRE] = BLK_SUM_W'(xspec_sum[m].v_re);
      xspec_sum_wide[m][SUM_VIM] = BLK_SUM_W'(xspec_sum[m].v_im);
      xspec_sum_wide[m][SUM_S0]  = BLK_SUM_W'(xspec_sum[m].s0);
      xspec_sum_wide[m][SUM_S1]  = BLK_SUM_W'(xspec_sum[m].s1);
      xspec_sum_wide[m][SUM_S2]  = BLK_SUM_W'(xspec_sum[m].s2);
    end
  end

  tic_est_weight #(
      .NUM_CH(NUM_CH)
  ) u_est_weight (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_q_valid   (q_valid),
      .i_q_row     (q_row),
      .i_q_pos     (q_pos),
      .i_q_last    (q_last),
      .i_q         (q_power),
      .i_q_exp     (q_exp),
      .i_p_add     (p_add),
      .i_form      (form),
      .i_floor_log2(i_floor_log2),
      .o_forming   (forming),
      .o_r_we      (r_we),
      .o_r_row     (r_row),
      .o_r_data    (r_data),
      .o_beat      (beat_ctx)
  );

  assign o_beat = beat_ctx;

`ifndef SYNTHESIS
  localparam int BLK_VERDICT_MAX = 48;
  localparam logic signed [BLK_S1_W:0] S1_BOUND = (BLK_S1_W + 1)'(1) <<< (BLK_S1_W - 1);
  localparam logic signed [BLK_S2_W:0] S2_BOUND = (BLK_S2_W + 1)'(1) <<< (BLK_S2_W - 2);

  int   since_done_r;
  logic done_seen_r;
  int   verdict_wait_r;
  logic blk_in_range;
  logic win_s2_positive;
  int   ovr_words_r;
  int   ovr_words_blk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_done_r   <= 0;
      done_seen_r    <= 1'b0;
      verdict_wait_r <= 0;
    end else begin
      since_done_r <= o_blk_done ? 1 : since_done_r + 1;
      done_seen_r  <= done_seen_r | o_blk_done;
      if (o_blk_done) begin
        verdict_wait_r <= 1;
      end else if (i_blk_verdict_valid) begin
        verdict_wait_r <= 0;
      end else if (verdict_wait_r != 0) begin
        verdict_wait_r <= verdict_wait_r + 1;
      end
    end
  end

  always_comb begin
    blk_in_range = (o_blk_cnt <= BLK_CNT_W'(BLK_WORDS));
    for (int c = 0; c < NUM_CH; c++) begin
      logic signed [BLK_S1_W:0] s1;
      logic signed [BLK_S1_W:0] alt;
      logic signed [BLK_S2_W:0] s2;
      logic signed [BLK_S2_W:0] x;
      s1  = (BLK_S1_W + 1)'($signed(o_blk_s1[c]));
      alt = (BLK_S1_W + 1)'($signed(o_blk_alt[c]));
      s2  = (BLK_S2_W + 1)'($signed(o_blk_s2[c]));
      x   = (BLK_S2_W + 1)'($signed(o_blk_x[c]));
      blk_in_range &= (s1 >= -S1_BOUND) && (s1 <= S1_BOUND);
      blk_in_range &= (alt >= -S1_BOUND) && (alt <= S1_BOUND);
      blk_in_range &= (s2 >= 0) && (s2 <= S2_BOUND);
      blk_in_range &= (x >= -S2_BOUND) && (x <= S2_BOUND);
    end
  end

  // unsaturated count of overranged valid words, from the word stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_words_r     <= 0;
      ovr_words_blk_r <= 0;
    end else if (started) begin
      ovr_words_r <= (slot == '0 ? 0 : ovr_words_r) + int'(tag_r.valid && ovr_any_r);
      if (slot == BLK_WORDS_LOG2'(BLK_WORDS - 1)) begin
        ovr_words_blk_r <= ovr_words_r + int'(tag_r.valid && ovr_any_r);
      end
    end
  end

  a_blk_ovr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_blk_done |-> o_blk_ovr == (ovr_words_blk_r > BLK_WORDS / 64));

  a_ovr_count_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(blk_ovr_cnt_r) <= OVR_LIMIT + 1);

  a_blk_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_blk_done && done_seen_r |-> since_done_r == BLK_WORDS);

  a_wstart_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_r.wstart && in_window_r |-> slot_r == BLK_WORDS_LOG2'(BLK_WORDS - 1));

  a_blk_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_done |=> !o_blk_done);

  a_verdict_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_blk_verdict_valid |-> verdict_wait_r != 0);

  a_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_wait_r <= BLK_VERDICT_MAX);

  a_verdict_before_next_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_done |-> verdict_wait_r == 0);

  a_snap_after_last_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_r |-> closed_valid_r);

  a_one_window_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_r.wstart && in_window_r |-> !closed_valid_r || snap_r);

  // window sums are stale until the fold after a snapshot or reset has passed them
  always_comb begin
    win_s2_positive = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      win_s2_positive &= (win_fresh_r || !win_r[c].s2[ACC_W-1]) && !o_snap_s2[c][ACC_W-1];
    end
  end

  a_win_s2_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_s2_positive);

  a_sums_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_done |-> blk_in_range);

  a_fold_idle_at_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_verdict_valid |-> !fold_busy_r);

  a_fold_done_before_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_chan.blk_last |-> !fold_busy_r);

  a_fold_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_blk_verdict_valid |=> fold_busy_r && fold_ch_r == '0
                            ##(NUM_CH - 1) fold_last ##1 !fold_busy_r);

  a_snap_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_r |-> !fold_busy_r && fold_ch_r == '0 && !win_fresh_r);
`endif

endmodule
