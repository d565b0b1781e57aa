module tic_qual
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  qual_cfg_t                                i_cfg,
    input  logic      [     LANES-1:0][   OUT_W-1:0] i_data,
    input  word_tag_t                                i_tag,
    input  logic      [     LANES-1:0]               i_ovr,
    output logic      [     LANES-1:0][     S_W-1:0] o_s,
    output word_tag_t                                o_tag,
    output logic      [     LANES-1:0]               o_ovr,
    output logic                                     o_accept,
    output logic                                     o_gate_invalid,
    output logic                                     o_quiet,
    input  logic                                     i_blk_done,
    input  logic      [    NUM_CH-1:0][BLK_S1_W-1:0] i_blk_s1,
    input  logic      [    NUM_CH-1:0][BLK_S1_W-1:0] i_blk_alt,
    input  logic      [    NUM_CH-1:0][BLK_S2_W-1:0] i_blk_s2,
    input  logic      [    NUM_CH-1:0][BLK_S2_W-1:0] i_blk_x,
    input  logic      [ BLK_CNT_W-1:0]               i_blk_cnt,
    input  logic                                     i_blk_ovr,
    output logic                                     o_blk_verdict_valid,
    output logic                                     o_blk_pass,
    input  logic                                     i_snap_valid,
    input  logic      [WORD_CNT_W-1:0]               i_snap_cnt,
    input  logic      [WORD_CNT_W-1:0]               i_snap_gated,
    input  logic      [WIN_LOG2_W-1:0]               i_snap_win_log2,
    input  logic                                     i_snap_sat,
    input  logic                                     i_snap_bypass,
    input  logic                                     i_snap_apply,
    input  logic                                     i_snap_tracking,
    output logic                                     o_verdict_valid,
    output logic                                     o_eligible,
    output logic      [      WR_W-1:0]               o_win_reasons,
    output logic      [      BR_W-1:0]               o_win_blk_reasons,
    output logic                                     o_freeze
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam int BLK_WORDS_LOG2 = BLOCK_LOG2 + CH_W - LANE_W;

  // at NUM_CH 8 and 16 an alternating tone is left to the spectral estimator
  localparam bit ALT_TEST = NUM_CH == 4;

  localparam qual_cfg_t CFG_RESET = '{
      pow_min: POW_MIN_RESET,
      tone_th: TONE_TH_RESET,
      rho_dc_th: RHO_DC_TH_RESET,
      rho_nyq_th: RHO_NYQ_TH_RESET,
      gate_max: GATE_MAX_RESET,
      min_fill: MIN_FILL_RESET
  };

  // two shared multipliers, a x b
  localparam int MUL_A_W = 24;
  localparam int MUL_B_W = BLK_S1_W;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int TH_W = 16;

  // block totals over the channels
  localparam int PB_W = BLK_S2_W - 1 + CH_W;
  localparam int XB_W = BLK_S2_W + CH_W;
  localparam int SQ_W = 2 * BLK_S1_W - 1;
  localparam int M2_W = SQ_W + CH_W;
  localparam int NB_W = BLK_CNT_W;
  localparam int SILENCE_W = $bits(i_cfg.pow_min) + BLK_CNT_W + LANE_W;
  localparam int TONE_W = MUL_A_W + PB_W;
  localparam int RHO_W = TH_W + PB_W;

  // comparison widths
  localparam int TONE_CMP_W = ((M2_W + TH_W > TONE_W) ? M2_W + TH_W : TONE_W) + 1;
  localparam int RHO_CMP_W = ((XB_W + 1 + TH_W > RHO_W + 1) ? XB_W + 1 + TH_W : RHO_W + 1) + 1;

  // window thresholds, 1/256 of the window's words
  localparam int FRAC_W = 8;
  localparam int WIN_CMP_W = FRAC_W + (1 << WIN_LOG2_W) + CH_W - LANE_W;

  // step schedule, two bubbles so that the tone scale is back in time
  localparam int STEP_SCALE = NUM_CH;
  localparam int STEP_TONE = NUM_CH + 3;
  localparam int STEP_DC = NUM_CH + 4;
  localparam int STEP_NYQ = NUM_CH + 5;
  localparam int STEP_W = $clog2(STEP_NYQ + 1);

  typedef enum logic [2:0] {
    OP_NONE,
    OP_CHAN,
    OP_SCALE,
    OP_TONE,
    OP_DC,
    OP_NYQ
  } op_e;

  // the verdict of the sub-block after a word's own must be known when the word is gated
  localparam int SUB_VERDICT_CYCLES = 7;

  if (QUAL_DELAY != (2 << SUB_WORDS_LOG2) - 2 + SUB_VERDICT_CYCLES) begin : g_bad_delay
    $error("QUAL_DELAY must be 2 * 2^SUB_WORDS_LOG2 - 2 + SUB_VERDICT_CYCLES");
  end

  // block and sub-block position of the undelayed word, from the first window start
  logic                      started_r;
  logic                      started;
  logic [BLK_WORDS_LOG2-1:0] slot_r;
  logic [BLK_WORDS_LOG2-1:0] slot;
  logic                      blk_first;
  logic                      sub_first;
  logic                      sub_last;
  logic                      blk_last;

  assign started   = started_r | i_tag.wstart;
  assign slot      = i_tag.wstart ? '0 : slot_r + 1'b1;
  assign blk_first = started & (slot == '0);
  assign blk_last  = started & (slot == '1);
  assign sub_first = started & (slot[SUB_WORDS_LOG2-1:0] == '0);
  assign sub_last  = started & (slot[SUB_WORDS_LOG2-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      slot_r    <= '0;
    end else begin
      started_r <= started;
      slot_r    <= slot;
    end
  end

  // thresholds, sampled at the first word of every block
  qual_cfg_t cfg_blk_r;
  qual_cfg_t cfg_prev_r;
  qual_cfg_t cfg_judge_r;
  logic [$bits(TONE_TH_RESET)-1:0] tone_th_word;
  logic [$bits(POW_MIN_RESET)-1:0] pow_min_word;

  assign tone_th_word = blk_first ? i_cfg.tone_th : cfg_blk_r.tone_th;
  assign pow_min_word = blk_first ? i_cfg.pow_min : cfg_blk_r.pow_min;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_blk_r   <= CFG_RESET;
      cfg_prev_r  <= CFG_RESET;
      cfg_judge_r <= CFG_RESET;
    end else begin
      if (blk_first) begin
        cfg_blk_r  <= i_cfg;
        cfg_prev_r <= cfg_blk_r;
      end
      if (i_blk_done) begin
        cfg_judge_r <= cfg_prev_r;
      end
    end
  end

  // sub-block tone test
  logic            tone_gate;
  logic            sub_verdict_valid;
  logic [BR_W-1:0] sub_blk_reasons;

  tic_qual_sub #(
      .NUM_CH(NUM_CH)
  ) u_sub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_data         (i_data),
      .i_valid        (i_tag.valid),
      .i_sub_first    (sub_first),
      .i_sub_last     (sub_last),
      .i_blk_last     (blk_last),
      .i_tone_th      (tone_th_word),
      .i_pow_min      (pow_min_word),
      .o_gate         (tone_gate),
      .o_quiet        (o_quiet),
      .o_verdict_valid(sub_verdict_valid),
      .o_blk_reasons  (sub_blk_reasons)
  );

  // statistics delay on s, so that a word's sub-block verdicts are known before it is summed
  // one shift register per lane keeps every array of flops below the flow's memory limit
  for (genvar l = 0; l < LANES; l++) begin : g_delay
    logic [QUAL_DELAY-1:0][S_W:0] lane_r;

    always_ff @(posedge i_clk) begin
      lane_r <= {lane_r[QUAL_DELAY-2:0], {i_ovr[l], round_to_s(i_data[l])}};
    end

    assign o_s[l]   = lane_r[QUAL_DELAY-1][S_W-1:0];
    assign o_ovr[l] = lane_r[QUAL_DELAY-1][S_W];
  end

  logic [QUAL_DELAY-1:0][$bits(word_tag_t)-1:0] delay_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_tag_r <= '0;
    end else begin
      delay_tag_r <= {delay_tag_r[QUAL_DELAY-2:0], i_tag};
    end
  end

  assign o_tag = word_tag_t'(delay_tag_r[QUAL_DELAY-1]);

  // word gate on the delayed stream, the word before the one on o_tag
  logic valid_w_r;
  logic valid_prev_r;
  logic valid_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_w_r    <= 1'b0;
      valid_prev_r <= 1'b0;
    end else begin
      valid_w_r    <= o_tag.valid;
      valid_prev_r <= valid_w_r;
    end
  end

  assign valid_accept   = valid_prev_r & valid_w_r & o_tag.valid;
  assign o_accept       = valid_accept & ~tone_gate;
  assign o_gate_invalid = ~valid_accept;

  // block step counter
  logic              busy_r;
  logic [STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (i_blk_done) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (busy_r) begin
      step_r <= step_r + 1'b1;
      if (step_r == STEP_W'(STEP_NYQ)) begin
        busy_r <= 1'b0;
      end
    end
  end

  // operand select, multiplier 1 takes the upper part of PB
  op_e                 op_sel;
  logic [ MUL_A_W-1:0] mul_a_sel    [2];
  logic [ MUL_B_W-1:0] mul_b_sel    [2];
  logic [BLK_S2_W-1:0] s2_sel;
  logic [BLK_S2_W-1:0] x_sel;
  logic [    CH_W-1:0] chan;
  logic [ MUL_B_W-1:0] s1_abs;
  logic [ MUL_B_W-1:0] alt_abs;
  logic [    NB_W-1:0] nb;
  logic [    PB_W-1:0] pb_r;
  logic [ MUL_B_W-1:0] pb_low;
  logic [ MUL_B_W-1:0] pb_high;
  logic [ MUL_A_W-1:0] tone_scale_r;

  assign chan    = CH_W'(step_r);
  assign nb      = i_blk_cnt << (LANE_W - CH_W);
  assign pb_low  = pb_r[MUL_B_W-1:0];
  assign pb_high = MUL_B_W'(pb_r[PB_W-1:MUL_B_W]);

  always_comb begin
    logic signed [BLK_S1_W-1:0] s1;
    logic signed [BLK_S1_W-1:0] alt;
    s1      = i_blk_s1[chan];
    alt     = i_blk_alt[chan];
    s1_abs  = s1[BLK_S1_W-1] ? -s1 : s1;
    alt_abs = alt[BLK_S1_W-1] ? -alt : alt;
  end

  always_comb begin
    op_sel    = OP_NONE;
    mul_a_sel = '{default: '0};
    mul_b_sel = '{default: '0};
    s2_sel    = '0;
    x_sel     = '0;
    if (busy_r) begin
      if (step_r < STEP_W'(STEP_SCALE)) begin
        op_sel       = OP_CHAN;
        mul_a_sel[0] = MUL_A_W'(s1_abs);
        mul_b_sel[0] = s1_abs;
        mul_a_sel[1] = MUL_A_W'(alt_abs);
        mul_b_sel[1] = alt_abs;
        s2_sel       = i_blk_s2[chan];
        x_sel        = i_blk_x[chan];
      end else begin
        case (step_r)
          STEP_W'(STEP_SCALE): begin
            op_sel       = OP_SCALE;
            mul_a_sel[0] = cfg_judge_r.pow_min;
            mul_b_sel[0] = MUL_B_W'(i_blk_cnt);
            mul_a_sel[1] = MUL_A_W'(cfg_judge_r.tone_th);
            mul_b_sel[1] = MUL_B_W'(nb);
          end
          STEP_W'(STEP_TONE): begin
            op_sel    = OP_TONE;
            mul_a_sel = '{tone_scale_r, tone_scale_r};
            mul_b_sel = '{pb_low, pb_high};
          end
          STEP_W'(STEP_DC): begin
            op_sel    = OP_DC;
            mul_a_sel = '{2{MUL_A_W'(cfg_judge_r.rho_dc_th)}};
            mul_b_sel = '{pb_low, pb_high};
          end
          STEP_W'(STEP_NYQ): begin
            op_sel    = OP_NYQ;
            mul_a_sel = '{2{MUL_A_W'(cfg_judge_r.rho_nyq_th)}};
            mul_b_sel = '{pb_low, pb_high};
          end
          default: ;
        endcase
      end
    end
  end

  op_e                op_r;
  logic [MUL_A_W-1:0] mul_a_r[2];
  logic [MUL_B_W-1:0] mul_b_r[2];

  always_ff @(posedge i_clk) begin
    mul_a_r <= mul_a_sel;
    mul_b_r <= mul_b_sel;
  end

  // multiply
  op_e                op_mul_r;
  logic [MUL_P_W-1:0] prod_r   [2];

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      prod_r[m] <= MUL_P_W'(mul_a_r[m]) * MUL_P_W'(mul_b_r[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r     <= OP_NONE;
      op_mul_r <= OP_NONE;
    end else begin
      op_r     <= op_sel;
      op_mul_r <= op_r;
    end
  end

  // route products to the block totals
  logic        [     M2_W-1:0] m2_r;
  logic        [     M2_W-1:0] a2_r;
  logic signed [     XB_W-1:0] xb_r;
  logic        [SILENCE_W-1:0] silence_bound_r;
  logic        [   TONE_W-1:0] tone_bound_r;
  logic        [    RHO_W-1:0] dc_bound_r;
  logic        [    RHO_W-1:0] nyq_bound_r;
  logic        [   TONE_W-1:0] prod_joined;
  logic                        judge_r;

  assign prod_joined = (TONE_W'(prod_r[1]) << MUL_B_W) + TONE_W'(prod_r[0]);

  always_ff @(posedge i_clk) begin
    if (i_blk_done) begin
      m2_r <= '0;
      a2_r <= '0;
      pb_r <= '0;
      xb_r <= '0;
    end else begin
      if (op_mul_r == OP_CHAN) begin
        m2_r <= m2_r + M2_W'(prod_r[0][SQ_W-1:0]);
        a2_r <= a2_r + M2_W'(prod_r[1][SQ_W-1:0]);
      end

      // PB and XB take no product, so they are summed as their operands are selected
      if (op_sel == OP_CHAN) begin
        pb_r <= pb_r + PB_W'(s2_sel);
        xb_r <= xb_r + XB_W'($signed(x_sel));
      end
    end
    case (op_mul_r)
      OP_SCALE: begin
        silence_bound_r <= SILENCE_W'(prod_r[0]) << LANE_W;
        tone_scale_r    <= MUL_A_W'(prod_r[1]);
      end
      OP_TONE: tone_bound_r <= prod_joined;
      OP_DC:   dc_bound_r <= RHO_W'(prod_joined);
      OP_NYQ:  nyq_bound_r <= RHO_W'(prod_joined);
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_r <= 1'b0;
    end else begin
      judge_r <= (op_mul_r == OP_NYQ);
    end
  end

  // block tests
  logic [BR_W-1:0] blk_reasons;
  logic [BR_W-1:0] blk_reasons_r;
  logic            blk_verdict_r;

  always_comb begin
    logic [TONE_CMP_W-1:0] m2_scaled;
    logic [TONE_CMP_W-1:0] a2_scaled;
    logic [TONE_CMP_W-1:0] tone_bound;
    logic signed [RHO_CMP_W-1:0] xb_scaled;
    logic signed [RHO_CMP_W-1:0] dc_bound;
    logic signed [RHO_CMP_W-1:0] nyq_bound;
    m2_scaled                = TONE_CMP_W'(m2_r) << TH_W;
    a2_scaled                = TONE_CMP_W'(a2_r) << TH_W;
    tone_bound               = TONE_CMP_W'(tone_bound_r);
    xb_scaled                = RHO_CMP_W'(xb_r) <<< TH_W;
    dc_bound                 = RHO_CMP_W'(dc_bound_r);
    nyq_bound                = RHO_CMP_W'(nyq_bound_r);
    blk_reasons              = '0;
    blk_reasons[BR_EMPTY]    = (i_blk_cnt == '0);
    blk_reasons[BR_OVR]      = i_blk_ovr;
    blk_reasons[BR_SILENCE]  = ((SILENCE_W + 1)'(pb_r) < (SILENCE_W + 1)'(silence_bound_r));
    blk_reasons[BR_TONE_DC]  = (m2_scaled > tone_bound);
    blk_reasons[BR_TONE_ALT] = ALT_TEST && (a2_scaled > tone_bound);
    blk_reasons[BR_RHO_DC]   = (xb_scaled > dc_bound);
    blk_reasons[BR_RHO_NYQ]  = (-xb_scaled > nyq_bound);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_verdict_r <= 1'b0;
      blk_reasons_r <= '0;
    end else begin
      blk_verdict_r <= judge_r;
      if (judge_r) begin
        blk_reasons_r <= blk_reasons;
      end
    end
  end

  assign o_blk_verdict_valid = blk_verdict_r;
  assign o_blk_pass = ~|blk_reasons_r;

  // block reasons of the window, with the sub-block trips of each block
  // the latest verdict is the first block of the next window when the snapshot arrives,
  // so it joins the OR one verdict late
  logic [BR_W-1:0] blk_reasons_or_r;
  logic [BR_W-1:0] blk_latest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_reasons_or_r <= '0;
      blk_latest_r     <= '0;
    end else if (blk_verdict_r) begin
      blk_reasons_or_r <= blk_reasons_or_r | blk_latest_r;
      blk_latest_r     <= blk_reasons_r | sub_blk_reasons;
    end else if (i_snap_valid) begin
      blk_reasons_or_r <= '0;
    end
  end

  // window verdict
  logic                 win_judge_r;
  logic [WIN_CMP_W-1:0] fill_bound_r;
  logic [WIN_CMP_W-1:0] gate_bound_r;
  logic [WIN_CMP_W-1:0] cnt_scaled_r;
  logic [WIN_CMP_W-1:0] gated_scaled_r;
  logic                 sat_r;
  logic                 bypass_r;
  logic                 apply_r;
  logic                 tracking_r;
  logic [     BR_W-1:0] win_blk_reasons_r;
  logic [ WIN_LOG2_W:0] words_log2;

  always_comb begin
    if (int'(i_snap_win_log2) + CH_W < LANE_W) begin
      words_log2 = '0;
    end else begin
      words_log2 = (WIN_LOG2_W + 1)'(i_snap_win_log2) + (WIN_LOG2_W + 1)'(CH_W - LANE_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_snap_valid) begin
      fill_bound_r      <= WIN_CMP_W'(cfg_judge_r.min_fill) << words_log2;
      gate_bound_r      <= WIN_CMP_W'(cfg_judge_r.gate_max) << words_log2;
      cnt_scaled_r      <= WIN_CMP_W'(i_snap_cnt) << FRAC_W;
      gated_scaled_r    <= WIN_CMP_W'(i_snap_gated) << FRAC_W;
      sat_r             <= i_snap_sat;
      bypass_r          <= i_snap_bypass;
      apply_r           <= i_snap_apply;
      tracking_r        <= i_snap_tracking;
      win_blk_reasons_r <= blk_reasons_or_r;
    end
  end

  logic [WR_W-1:0] win_reasons;

  always_comb begin
    win_reasons                  = '0;
    win_reasons[WR_FILL]         = (cnt_scaled_r < fill_bound_r);
    win_reasons[WR_GATE]         = (gated_scaled_r > gate_bound_r);
    win_reasons[WR_SAT]          = sat_r;
    win_reasons[WR_BYPASS]       = bypass_r;
    win_reasons[WR_NOT_TRACKING] = ~tracking_r;
    win_reasons[WR_APPLY]        = apply_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_judge_r       <= 1'b0;
      o_verdict_valid   <= 1'b0;
      o_eligible        <= 1'b0;
      o_win_reasons     <= '0;
      o_win_blk_reasons <= '0;
      o_freeze          <= 1'b0;
    end else begin
      win_judge_r <= i_snap_valid;
      o_verdict_valid <= win_judge_r;
      o_freeze        <= win_judge_r & tracking_r
                       & (win_reasons[WR_FILL] | win_reasons[WR_GATE] | win_reasons[WR_SAT]);
      if (win_judge_r) begin
        o_eligible        <= ~|win_reasons;
        o_win_reasons     <= win_reasons;
        o_win_blk_reasons <= win_blk_reasons_r;
      end
    end
  end

`ifndef SYNTHESIS
  localparam int BLK_VERDICT_MAX = 48;
  localparam int WIN_VERDICT_MAX = 8;

  int         blk_wait_r;
  int         win_wait_r;
  logic [1:0] valid_hist_r;

  // valid of the two slots before the current one, whatever their overrange
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_hist_r <= '0;
    end else begin
      valid_hist_r <= {valid_hist_r[0], o_tag.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_wait_r <= 0;
      win_wait_r <= 0;
    end else begin
      if (i_blk_done) begin
        blk_wait_r <= 1;
      end else if (blk_verdict_r) begin
        blk_wait_r <= 0;
      end else if (blk_wait_r != 0) begin
        blk_wait_r <= blk_wait_r + 1;
      end
      if (i_snap_valid) begin
        win_wait_r <= 1;
      end else if (o_verdict_valid) begin
        win_wait_r <= 0;
      end else if (win_wait_r != 0) begin
        win_wait_r <= win_wait_r + 1;
      end
    end
  end

  a_accept_three_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gate_invalid == !(&valid_hist_r && o_tag.valid));

  a_accept_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_accept == (!o_gate_invalid && !tone_gate));

  // blocks are whole, so the thresholds of a block are one sample behind at its hand-over
  a_blk_done_in_next_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_blk_done |-> int'(slot_r) >= QUAL_DELAY && int'(slot_r) < (1 << BLK_WORDS_LOG2) - 1);

  a_sub_verdict_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sub_verdict_valid |-> slot_r[SUB_WORDS_LOG2-1:0] == SUB_WORDS_LOG2'(SUB_VERDICT_CYCLES - 2));

  a_blk_idle_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_blk_done |-> blk_wait_r == 0 && !busy_r && !judge_r
                && op_r == OP_NONE && op_mul_r == OP_NONE);

  a_blk_verdict_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_verdict_r |-> blk_wait_r != 0);

  a_blk_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_wait_r <= BLK_VERDICT_MAX);

  a_snap_apart_from_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_snap_valid && blk_verdict_r));

  a_win_idle_at_snap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_valid |-> win_wait_r == 0);

  a_win_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_wait_r <= WIN_VERDICT_MAX);

  a_freeze_with_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freeze |-> o_verdict_valid);

  a_eligible_no_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_verdict_valid |-> o_eligible == (o_win_reasons == '0));

  // totals stay below their bounds, so no product or comparison is cut
  a_totals_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judge_r |-> m2_r <= (M2_W'(NUM_CH) << (2 * (BLK_S1_W - 1)))
             && a2_r <= (M2_W'(NUM_CH) << (2 * (BLK_S1_W - 1)))
             && pb_r <= (PB_W'(NUM_CH) << (BLK_S2_W - 2)));
`endif

endmodule
