module tic_qual_sub
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic [               LANES-1:0][OUT_W-1:0] i_data,
    input  logic                                       i_valid,
    input  logic                                       i_sub_first,
    input  logic                                       i_sub_last,
    input  logic                                       i_blk_last,
    input  logic [$bits(TONE_TH_RESET)-1:0]            i_tone_th,
    input  logic [$bits(POW_MIN_RESET)-1:0]            i_pow_min,
    output logic                                       o_gate,
    output logic                                       o_quiet,
    output logic                                       o_verdict_valid,
    output logic [                BR_W-1:0]            o_blk_reasons
);

  localparam int CH_W = $clog2(NUM_CH);
  localparam bit ALT_TEST = NUM_CH == 4;
  localparam int TH_W = $bits(TONE_TH_RESET);
  localparam int POW_W = $bits(POW_MIN_RESET);
  localparam int LANES_PER_CH = LANES / NUM_CH;
  localparam int GROUPS = LANES / 4;

  // sums over one sub-block, 128 samples
  localparam int WORD_SUM_W = S_W + LANE_W - CH_W;
  localparam int SUM_W = WORD_SUM_W + SUB_WORDS_LOG2;

  // one bit more, because -(-4096) does not fit the width of a single sample
  localparam int WORD_ALT_W = WORD_SUM_W + 1;
  localparam int GROUP_W = S_W + 2;
  localparam int NEG_W = LANE_W + 1;
  localparam int L_W = S_W + LANE_W + SUB_WORDS_LOG2;
  localparam int SQ_W = 2 * SUM_W;
  localparam int HALF = NUM_CH / 2;
  localparam int PART_W = SQ_W + CH_W - 1;
  localparam int MS_W = SQ_W + CH_W;
  localparam int LSQ_W = 2 * L_W;
  localparam int LSQ_HALF_W = L_W;
  localparam int TH_PROD_W = TH_W + LSQ_HALF_W;
  localparam int BOUND_W = TH_W + LSQ_W;
  localparam int BOUND_SHIFT = CH_W + 15;
  localparam int BOUND_Q_W = BOUND_W - BOUND_SHIFT;
  localparam int HELD_W = MS_W + 1;
  localparam int CMP_W = ((HELD_W > BOUND_Q_W) ? HELD_W : BOUND_Q_W) + 1;

  // change of the sums from the sub-block before, and L + L'
  localparam int STEP_W = SUM_W + 1;
  localparam int MAG_W = STEP_W - 1;
  localparam int STEP_SQ_W = 2 * STEP_W;
  localparam int STEP_PART_W = STEP_SQ_W + CH_W - 1;
  localparam int DS_W = STEP_SQ_W + CH_W;
  localparam int PAIR_W = L_W + 1;
  localparam int PAIR_SQ_W = 2 * PAIR_W;
  localparam int STEP_TH_PROD_W = TH_W + PAIR_W;
  localparam int STEP_BOUND_W = TH_W + PAIR_SQ_W;
  localparam int STEP_SHIFT = CH_W + 16;
  localparam int STEP_BOUND_Q_W = STEP_BOUND_W - STEP_SHIFT;
  localparam int STEP_HELD_W = DS_W + 1;
  localparam int STEP_CMP_W = ((STEP_HELD_W > STEP_BOUND_Q_W) ? STEP_HELD_W : STEP_BOUND_Q_W) + 1;

  // sub-blocks after a met condition in which a test may still be held
  localparam int HOLD_SUBS = 32;
  localparam int HOLD_W = $clog2(HOLD_SUBS + 1);

  typedef logic signed [S_W-1:0] s_t;

  if (NUM_CH % 2 != 0) begin : g_bad_num_ch
    $error("NUM_CH must be even, the squares are taken in two halves");
  end

  // sign of a sample in the alternating sum, by its parity within its channel
  function automatic logic alt_positive(input int lane, input logic odd_word);
    if (NUM_CH == LANES) begin
      return !odd_word;
    end
    return ((lane >> CH_W) & 1) == 0;
  endfunction

  // squarer that forms each cross product once, which a multiplier of x by itself does not
  // m is |x| less one for a negative x, and (m + 1)^2 = m^2 + 2m + 1
  function automatic logic [STEP_SQ_W-1:0] square(input logic negative, input logic [MAG_W-1:0] m);
    logic [STEP_SQ_W-1:0] sq;
    sq = STEP_SQ_W'({m, 1'b1}) & {STEP_SQ_W{negative}};

    // row i holds m_i at 2i and m_i m_j at i + j + 1 for every j > i
    for (int i = 0; i < MAG_W; i++) begin
      logic [STEP_SQ_W-1:0] row;
      row = ((STEP_SQ_W'(m) >> (i + 1)) << (2 * i + 2)) | (STEP_SQ_W'(1) << (2 * i));
      sq  = sq + (row & {STEP_SQ_W{m[i]}});
    end
    return sq;
  endfunction

  // a sum is one bit narrower than a change, so the top bit of its m is a constant zero
  function automatic logic [SQ_W-1:0] square_sum(input logic signed [SUM_W-1:0] x);
    logic negative;
    negative = x[SUM_W-1];
    return SQ_W'(square(negative, MAG_W'(x[SUM_W-2:0] ^ {(SUM_W - 1) {negative}})));
  endfunction

  function automatic logic [STEP_SQ_W-1:0] square_step(input logic signed [STEP_W-1:0] x);
    logic negative;
    negative = x[STEP_W-1];
    return square(negative, x[STEP_W-2:0] ^ {(STEP_W - 1) {negative}});
  endfunction

  // round, invalid words add nothing
  s_t   s_r          [LANES];
  logic valid_s_r;
  logic first_s_r;
  logic last_s_r;
  logic odd_word_s_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      s_r[l] <= i_valid ? round_to_s(i_data[l]) : '0;
    end
  end

  // word parity within the sub-block, which is the sample parity of a channel at NUM_CH 16
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_word_s_r <= 1'b0;
    end else begin
      odd_word_s_r <= i_sub_first ? 1'b0 : !odd_word_s_r;
    end
  end

  // word sums per channel and magnitude sums per group of four lanes
  logic signed [WORD_SUM_W-1:0] word_s_r     [NUM_CH];
  logic signed [WORD_ALT_W-1:0] word_a_r     [NUM_CH];
  logic        [   GROUP_W-1:0] group_r      [GROUPS];
  logic        [     NEG_W-1:0] negative_r;
  logic                         valid_w_r;
  logic                         first_w_r;
  logic                         last_w_r;

  logic signed [WORD_SUM_W-1:0] word_s_nxt   [NUM_CH];
  logic signed [WORD_ALT_W-1:0] word_a_nxt   [NUM_CH];
  logic        [   GROUP_W-1:0] group_nxt    [GROUPS];
  logic        [     NEG_W-1:0] negative_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      word_s_nxt[c] = '0;
      word_a_nxt[c] = '0;
      for (int i = 0; i < LANES_PER_CH; i++) begin
        word_s_nxt[c] = word_s_nxt[c] + WORD_SUM_W'(s_r[c+i*NUM_CH]);
        if (alt_positive(c + i * NUM_CH, odd_word_s_r)) begin
          word_a_nxt[c] = word_a_nxt[c] + WORD_ALT_W'(s_r[c+i*NUM_CH]);
        end else begin
          word_a_nxt[c] = word_a_nxt[c] - WORD_ALT_W'(s_r[c+i*NUM_CH]);
        end
      end
    end

    // a negative sample adds its ones' complement here and its missing one in the count
    negative_nxt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_nxt[g] = '0;
      for (int i = 0; i < 4; i++) begin
        logic sign;
        sign         = s_r[4*g+i][S_W-1];
        group_nxt[g] = group_nxt[g] + GROUP_W'(s_r[4*g+i] ^ {S_W{sign}});
        negative_nxt = negative_nxt + NEG_W'(sign);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    word_s_r   <= word_s_nxt;
    word_a_r   <= word_a_nxt;
    group_r    <= group_nxt;
    negative_r <= negative_nxt;
  end

  // accumulate, the sums are whole in the cycle after the last word
  // the step sums start from the negated sums of the sub-block before, which are whole in the
  // cycle that the first word is added, and L + L' likewise from L'
  logic signed [ SUM_W-1:0] acc_s_r       [NUM_CH];
  logic signed [ SUM_W-1:0] acc_a_r       [NUM_CH];
  logic        [   L_W-1:0] acc_l_r;
  logic signed [STEP_W-1:0] acc_step_s_r  [NUM_CH];
  logic signed [STEP_W-1:0] acc_step_a_r  [NUM_CH];
  logic        [PAIR_W-1:0] acc_pair_r;
  logic                     whole_acc_r;
  logic                     done_r;
  logic                     second_r;
  logic                     part_valid_r;
  logic                     total_valid_r;

  logic        [   L_W-1:0] group_sum;

  always_comb begin
    group_sum = L_W'(negative_r);
    for (int g = 0; g < GROUPS; g++) begin
      group_sum = group_sum + L_W'(group_r[g]);
    end
  end

  // reset only so that a gate-level run from unknown state stays known, because the
  // cell models keep "clear on the first word" unknown when the old sum is unknown
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        acc_s_r[c]      <= '0;
        acc_a_r[c]      <= '0;
        acc_step_s_r[c] <= '0;
        acc_step_a_r[c] <= '0;
      end
      acc_l_r    <= '0;
      acc_pair_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        acc_s_r[c] <= (first_w_r ? '0 : acc_s_r[c]) + SUM_W'(word_s_r[c]);
        acc_a_r[c] <= (first_w_r ? '0 : acc_a_r[c]) + SUM_W'(word_a_r[c]);
        if (first_w_r) begin
          acc_step_s_r[c] <= STEP_W'(word_s_r[c]) - STEP_W'(acc_s_r[c]);
          acc_step_a_r[c] <= STEP_W'(word_a_r[c]) - STEP_W'(acc_a_r[c]);
        end else begin
          acc_step_s_r[c] <= acc_step_s_r[c] + STEP_W'(word_s_r[c]);
          acc_step_a_r[c] <= acc_step_a_r[c] + STEP_W'(word_a_r[c]);
        end
      end
      acc_l_r    <= (first_w_r ? '0 : acc_l_r) + group_sum;
      acc_pair_r <= (first_w_r ? PAIR_W'(acc_l_r) : acc_pair_r) + PAIR_W'(group_sum);
    end
  end

  // every word slot of the sub-block valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      whole_acc_r <= 1'b0;
    end else begin
      whole_acc_r <= (first_w_r || whole_acc_r) && valid_w_r;
    end
  end

  // held for the sub-block, the word inputs move on before the tests use them
  logic [ TH_W-1:0] th_r;
  logic [POW_W-1:0] pow_r;
  logic             blk_last_r;
  logic             whole_r;

  always_ff @(posedge i_clk) begin
    if (i_sub_last) begin
      th_r  <= i_tone_th;
      pow_r <= i_pow_min;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_last_r <= 1'b0;
      whole_r    <= 1'b0;
    end else begin
      if (i_sub_last) begin
        blk_last_r <= i_blk_last;
      end
      if (done_r) begin
        whole_r <= whole_acc_r;
      end
    end
  end

  // squares in two passes, the lower half of the channels first
  // the upper half is held for one cycle, because the accumulators restart under it
  logic signed [    SUM_W-1:0] hold_s_r     [HALF];
  logic signed [    SUM_W-1:0] hold_a_r     [HALF];
  logic signed [   STEP_W-1:0] hold_step_s_r[HALF];
  logic signed [   STEP_W-1:0] hold_step_a_r[HALF];
  logic        [     SQ_W-1:0] sq_s_r       [HALF];
  logic        [     SQ_W-1:0] sq_a_r       [HALF];
  logic        [STEP_SQ_W-1:0] sq_step_s_r  [HALF];
  logic        [STEP_SQ_W-1:0] sq_step_a_r  [HALF];

  logic signed [    SUM_W-1:0] pass_s       [HALF];
  logic signed [    SUM_W-1:0] pass_a       [HALF];
  logic signed [   STEP_W-1:0] pass_step_s  [HALF];
  logic signed [   STEP_W-1:0] pass_step_a  [HALF];

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      pass_s[i]      = done_r ? acc_s_r[i] : hold_s_r[i];
      pass_a[i]      = done_r ? acc_a_r[i] : hold_a_r[i];
      pass_step_s[i] = done_r ? acc_step_s_r[i] : hold_step_s_r[i];
      pass_step_a[i] = done_r ? acc_step_a_r[i] : hold_step_a_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < HALF; i++) begin
      sq_s_r[i]        <= square_sum(pass_s[i]);
      sq_a_r[i]        <= square_sum(pass_a[i]);
      sq_step_s_r[i]   <= square_step(pass_step_s[i]);
      sq_step_a_r[i]   <= square_step(pass_step_a[i]);
      hold_s_r[i]      <= acc_s_r[HALF+i];
      hold_a_r[i]      <= acc_a_r[HALF+i];
      hold_step_s_r[i] <= acc_step_s_r[HALF+i];
      hold_step_a_r[i] <= acc_step_a_r[HALF+i];
    end
  end

  // sums of squares, the first pass in the cycle after it
  logic [     PART_W-1:0] part_s_r;
  logic [     PART_W-1:0] part_a_r;
  logic [STEP_PART_W-1:0] part_step_s_r;
  logic [STEP_PART_W-1:0] part_step_a_r;
  logic [       MS_W-1:0] ms_r;
  logic [       MS_W-1:0] as_r;
  logic [       DS_W-1:0] ds_r;
  logic [       DS_W-1:0] da_r;

  logic [     PART_W-1:0] part_s_nxt;
  logic [     PART_W-1:0] part_a_nxt;
  logic [STEP_PART_W-1:0] part_step_s_nxt;
  logic [STEP_PART_W-1:0] part_step_a_nxt;

  always_comb begin
    part_s_nxt      = '0;
    part_a_nxt      = '0;
    part_step_s_nxt = '0;
    part_step_a_nxt = '0;
    for (int i = 0; i < HALF; i++) begin
      part_s_nxt      = part_s_nxt + PART_W'(sq_s_r[i]);
      part_a_nxt      = part_a_nxt + PART_W'(sq_a_r[i]);
      part_step_s_nxt = part_step_s_nxt + STEP_PART_W'(sq_step_s_r[i]);
      part_step_a_nxt = part_step_a_nxt + STEP_PART_W'(sq_step_a_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    part_s_r      <= part_s_nxt;
    part_a_r      <= part_a_nxt;
    part_step_s_r <= part_step_s_nxt;
    part_step_a_r <= part_step_a_nxt;
    ms_r          <= MS_W'(part_s_r) + MS_W'(part_s_nxt);
    as_r          <= MS_W'(part_a_r) + MS_W'(part_a_nxt);
    ds_r          <= DS_W'(part_step_s_r) + DS_W'(part_step_s_nxt);
    da_r          <= DS_W'(part_step_a_r) + DS_W'(part_step_a_nxt);
  end

  // L^2 first, then TONE_TH times each half of it, the low half on the same multiplier
  logic [      L_W-1:0] wide_a;
  logic [      L_W-1:0] wide_b;
  logic [    LSQ_W-1:0] wide_r;
  logic [TH_PROD_W-1:0] th_high_r;
  logic [BOUND_Q_W-1:0] bound_r;
  logic                 loud_part_r;
  logic                 loud_r;

  assign wide_a = done_r ? acc_l_r : L_W'(th_r);
  assign wide_b = done_r ? acc_l_r : wide_r[LSQ_HALF_W-1:0];

  always_ff @(posedge i_clk) begin
    wide_r <= LSQ_W'(wide_a) * LSQ_W'(wide_b);
    th_high_r <= TH_PROD_W'(th_r) * TH_PROD_W'(wide_r[LSQ_W-1:LSQ_HALF_W]);
    loud_part_r <= wide_r >= (LSQ_W'(pow_r) << (2 * (LANE_W + SUB_WORDS_LOG2)));
    bound_r <= BOUND_Q_W'(((BOUND_W'(th_high_r) << LSQ_HALF_W) + BOUND_W'(wide_r)) >> BOUND_SHIFT);
    loud_r <= loud_part_r;
  end

  // (L + L')^2 and its bound in the same way, on a multiplier of its own
  logic [        PAIR_W-1:0] pair_a;
  logic [        PAIR_W-1:0] pair_b;
  logic [     PAIR_SQ_W-1:0] pair_r;
  logic [STEP_TH_PROD_W-1:0] step_th_high_r;
  logic [STEP_BOUND_Q_W-1:0] step_bound_r;

  assign pair_a = done_r ? acc_pair_r : PAIR_W'(th_r);
  assign pair_b = done_r ? acc_pair_r : pair_r[PAIR_W-1:0];

  always_ff @(posedge i_clk) begin
    pair_r <= PAIR_SQ_W'(pair_a) * PAIR_SQ_W'(pair_b);
    step_th_high_r <= STEP_TH_PROD_W'(th_r) * STEP_TH_PROD_W'(pair_r[PAIR_SQ_W-1:PAIR_W]);
    step_bound_r <= STEP_BOUND_Q_W'(
        ((STEP_BOUND_W'(step_th_high_r) << PAIR_W) + STEP_BOUND_W'(pair_r)) >> STEP_SHIFT);
  end

  // control beside the sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s_r     <= 1'b0;
      first_s_r     <= 1'b0;
      last_s_r      <= 1'b0;
      valid_w_r     <= 1'b0;
      first_w_r     <= 1'b0;
      last_w_r      <= 1'b0;
      done_r        <= 1'b0;
      second_r      <= 1'b0;
      part_valid_r  <= 1'b0;
      total_valid_r <= 1'b0;
    end else begin
      valid_s_r     <= i_valid;
      first_s_r     <= i_sub_first;
      last_s_r      <= i_sub_last;
      valid_w_r     <= valid_s_r;
      first_w_r     <= first_s_r;
      last_w_r      <= last_s_r;
      done_r        <= last_w_r;
      second_r      <= done_r;
      part_valid_r  <= second_r;
      total_valid_r <= part_valid_r;
    end
  end

  // verdict and the gate of the last three sub-blocks
  // NUM_CH * MS * 2^15 > TONE_TH * L^2 is tested as MS > floor(TONE_TH * L^2 / 2^(CH_W + 15)),
  // which is exact for an integer MS, and the held test likewise on MS + MS/8 + MS/16
  // the step tests are taken the same way on DS and DA against (L + L')^2 and 2^(CH_W + 16),
  // held on DS + DS/4 + DS/16
  logic [       BR_W-1:0] reasons;
  logic [       BR_W-1:0] met;
  logic [       BR_W-1:0] held;
  logic [     HELD_W-1:0] ms_held;
  logic [     HELD_W-1:0] as_held;
  logic [STEP_HELD_W-1:0] ds_held;
  logic [STEP_HELD_W-1:0] da_held;
  logic                   step;
  logic                   prev_full_r;
  logic [            2:0] trip_hist_r;
  logic [            1:0] quiet_hist_r;
  logic [       BR_W-1:0] sub_or_r;
  logic                   dc_prev_r;
  logic                   alt_prev_r;
  logic [     HOLD_W-1:0] dc_left_r;
  logic [     HOLD_W-1:0] alt_left_r;
  logic                   dc_may_hold;
  logic                   alt_may_hold;

  assign ms_held      = HELD_W'(ms_r) + HELD_W'(ms_r >> 3) + HELD_W'(ms_r >> 4);
  assign as_held      = HELD_W'(as_r) + HELD_W'(as_r >> 3) + HELD_W'(as_r >> 4);
  assign ds_held      = STEP_HELD_W'(ds_r) + STEP_HELD_W'(ds_r >> 2) + STEP_HELD_W'(ds_r >> 4);
  assign da_held      = STEP_HELD_W'(da_r) + STEP_HELD_W'(da_r >> 2) + STEP_HELD_W'(da_r >> 4);
  assign step         = whole_r && prev_full_r;
  assign dc_may_hold  = loud_r && dc_prev_r && dc_left_r != '0;
  assign alt_may_hold = ALT_TEST && loud_r && alt_prev_r && alt_left_r != '0;

  always_comb begin
    met = '0;
    met[BR_TONE_DC] = loud_r && (CMP_W'(ms_r) > CMP_W'(bound_r)
        || step && STEP_CMP_W'(ds_r) > STEP_CMP_W'(step_bound_r));
    met[BR_TONE_ALT] = ALT_TEST && loud_r && (CMP_W'(as_r) > CMP_W'(bound_r)
        || step && STEP_CMP_W'(da_r) > STEP_CMP_W'(step_bound_r));
    held = '0;
    held[BR_TONE_DC] = dc_may_hold && (CMP_W'(ms_held) > CMP_W'(bound_r)
        || step && STEP_CMP_W'(ds_held) > STEP_CMP_W'(step_bound_r));
    held[BR_TONE_ALT] = alt_may_hold && (CMP_W'(as_held) > CMP_W'(bound_r)
        || step && STEP_CMP_W'(da_held) > STEP_CMP_W'(step_bound_r));
    reasons = met | held;
  end

  // hold state, per test
  // the verdict of the sub-block before, and the sub-blocks left since the condition was last met
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_prev_r  <= 1'b0;
      alt_prev_r <= 1'b0;
      dc_left_r  <= '0;
      alt_left_r <= '0;
    end else if (total_valid_r) begin
      dc_prev_r  <= reasons[BR_TONE_DC];
      alt_prev_r <= reasons[BR_TONE_ALT];
      if (met[BR_TONE_DC]) begin
        dc_left_r <= HOLD_W'(HOLD_SUBS);
      end else if (dc_left_r != '0) begin
        dc_left_r <= dc_left_r - 1'b1;
      end
      if (met[BR_TONE_ALT]) begin
        alt_left_r <= HOLD_W'(HOLD_SUBS);
      end else if (alt_left_r != '0) begin
        alt_left_r <= alt_left_r - 1'b1;
      end
    end
  end

  // a step test needs this sub-block and the one before whole and loud
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_full_r <= 1'b0;
    end else if (total_valid_r) begin
      prev_full_r <= whole_r && loud_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_hist_r     <= '0;
      quiet_hist_r    <= '0;
      sub_or_r        <= '0;
      o_blk_reasons   <= '0;
      o_verdict_valid <= 1'b0;
    end else begin
      o_verdict_valid <= total_valid_r;
      if (total_valid_r) begin
        trip_hist_r  <= {trip_hist_r[1:0], |reasons};
        quiet_hist_r <= {quiet_hist_r[0], !loud_r};
        if (blk_last_r) begin
          sub_or_r      <= '0;
          o_blk_reasons <= sub_or_r | reasons;
        end else begin
          sub_or_r <= sub_or_r | reasons;
        end
      end
    end
  end

  assign o_gate  = |trip_hist_r;

  // the middle entry of the gate history is the gated word's own sub-block
  assign o_quiet = quiet_hist_r[1];

`ifndef SYNTHESIS
  localparam int RANGE_W = MS_W + CH_W + 1;
  localparam logic [RANGE_W-1:0] SCALED_MAX = RANGE_W'(1) << (2 * (L_W - 1));
  localparam int STEP_RANGE_W = DS_W + CH_W + 1;
  localparam logic [STEP_RANGE_W-1:0] STEP_SCALED_MAX = STEP_RANGE_W'(1) << (2 * (PAIR_W - 1));
  localparam int SLOTS = 1 << SUB_WORDS_LOG2;
  localparam int SLOT_W = SUB_WORDS_LOG2 + 1;

  // one verdict per sub-block, seven cycles after its last word
  a_verdict_per_sub_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sub_last |-> ##7 o_verdict_valid);

  a_sub_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_s_r |-> i_sub_first);

  // the second pass and the held thresholds need the next sub-block to be whole
  a_sub_block_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sub_last |=> !i_sub_last [* 7]);

  // shared squarers and multipliers against a plain square per sum, taken when the sums are whole
  logic [MS_W-1:0]             ms_check;
  logic [MS_W-1:0]             as_check;
  logic [DS_W-1:0]             ds_check;
  logic [DS_W-1:0]             da_check;
  logic [     2:0][  MS_W-1:0] ms_check_r;
  logic [     2:0][  MS_W-1:0] as_check_r;
  logic [     2:0][  DS_W-1:0] ds_check_r;
  logic [     2:0][  DS_W-1:0] da_check_r;
  logic [     2:0][   L_W-1:0] l_check_r;
  logic [     2:0][PAIR_W-1:0] pair_check_r;

  always_comb begin
    ms_check = '0;
    as_check = '0;
    ds_check = '0;
    da_check = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      ms_check = ms_check + MS_W'(acc_s_r[c] * acc_s_r[c]);
      as_check = as_check + MS_W'(acc_a_r[c] * acc_a_r[c]);
      ds_check = ds_check + DS_W'(acc_step_s_r[c] * acc_step_s_r[c]);
      da_check = da_check + DS_W'(acc_step_a_r[c] * acc_step_a_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    ms_check_r   <= {ms_check_r[1:0], ms_check};
    as_check_r   <= {as_check_r[1:0], as_check};
    ds_check_r   <= {ds_check_r[1:0], ds_check};
    da_check_r   <= {da_check_r[1:0], da_check};
    l_check_r    <= {l_check_r[1:0], acc_l_r};
    pair_check_r <= {pair_check_r[1:0], acc_pair_r};
  end

  a_shared_squares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> ms_r == ms_check_r[2] && as_r == as_check_r[2]);

  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> 64'(bound_r)
                   == (64'(th_r) * 64'(l_check_r[2]) * 64'(l_check_r[2])) >> BOUND_SHIFT);

  a_step_squares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> ds_r == ds_check_r[2] && da_r == da_check_r[2]);

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> 64'(step_bound_r)
                   == (64'(th_r) * 64'(pair_check_r[2]) * 64'(pair_check_r[2])) >> STEP_SHIFT);

  // products and totals are never cut
  a_totals_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> (RANGE_W'(ms_r) << CH_W) <= SCALED_MAX
                   && (RANGE_W'(as_r) << CH_W) <= SCALED_MAX);

  a_step_totals_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> (STEP_RANGE_W'(ds_r) << CH_W) <= STEP_SCALED_MAX
                   && (STEP_RANGE_W'(da_r) << CH_W) <= STEP_SCALED_MAX);

  // the step sums against the sums of the sub-block before, kept whole here
  logic signed [SUM_W-1:0] before_s_r    [NUM_CH];
  logic signed [SUM_W-1:0] before_a_r    [NUM_CH];
  logic        [  L_W-1:0] before_l_r;
  logic                    before_seen_r;
  logic                    step_sums_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_seen_r <= 1'b0;
    end else if (done_r) begin
      before_s_r    <= acc_s_r;
      before_a_r    <= acc_a_r;
      before_l_r    <= acc_l_r;
      before_seen_r <= 1'b1;
    end
  end

  always_comb begin
    step_sums_ok = acc_pair_r == PAIR_W'(acc_l_r) + PAIR_W'(before_l_r);
    for (int c = 0; c < NUM_CH; c++) begin
      step_sums_ok &= acc_step_s_r[c] == STEP_W'(acc_s_r[c]) - STEP_W'(before_s_r[c]);
      step_sums_ok &= acc_step_a_r[c] == STEP_W'(acc_a_r[c]) - STEP_W'(before_a_r[c]);
    end
  end

  a_step_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r && before_seen_r |-> step_sums_ok);

  // valid word slots counted per sub-block, against the flags that enable the step tests
  logic [SLOT_W-1:0] slots_r;
  logic [SLOT_W-1:0] slots_now;
  logic [SLOT_W-1:0] slots_this_r;
  logic [SLOT_W-1:0] slots_before_r;

  assign slots_now = (i_sub_first ? '0 : slots_r) + SLOT_W'(i_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r        <= '0;
      slots_this_r   <= '0;
      slots_before_r <= '0;
    end else begin
      slots_r <= slots_now;
      if (i_sub_last) begin
        slots_this_r   <= slots_now;
        slots_before_r <= slots_this_r;
      end
    end
  end

  a_step_applies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> step == (slots_this_r == SLOT_W'(SLOTS) && slots_before_r == SLOT_W'(SLOTS)
                            && !quiet_hist_r[0]));
`endif

endmodule
