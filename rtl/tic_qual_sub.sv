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
    output logic                                       o_verdict_valid,
    output logic [                BR_W-1:0]            o_blk_reasons
);

  localparam int CH_W = $clog2(NUM_CH);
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
  localparam int L_W = S_W + LANE_W + SUB_WORDS_LOG2;
  localparam int SQ_W = 2 * SUM_W;
  localparam int PART_W = SQ_W + 2;
  localparam int MS_W = SQ_W + CH_W;
  localparam int LSQ_W = 2 * L_W;
  localparam int LSQ_HALF_W = L_W;
  localparam int TH_PROD_W = TH_W + LSQ_HALF_W;
  localparam int BOUND_W = TH_W + LSQ_W;
  localparam int CMP_W = ((MS_W + CH_W + 15 > BOUND_W) ? MS_W + CH_W + 15 : BOUND_W) + 1;
  localparam int PARTS = (NUM_CH + 3) / 4;

  typedef logic signed [S_W-1:0] s_t;


  // sign of a sample in the alternating sum, by its parity within its channel
  function automatic logic alt_positive(input int lane, input logic odd_word);
    if (NUM_CH == LANES) begin
      return !odd_word;
    end
    return ((lane >> CH_W) & 1) == 0;
  endfunction

  // round, invalid words add nothing
  s_t               s_r          [LANES];
  logic             first_s_r;
  logic             last_s_r;
  logic             blk_last_s_r;
  logic [ TH_W-1:0] th_s_r;
  logic [POW_W-1:0] pow_s_r;
  logic             odd_word_s_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      s_r[l] <= i_valid ? round_to_s(i_data[l]) : '0;
    end
    th_s_r  <= i_tone_th;
    pow_s_r <= i_pow_min;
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
  logic                         first_w_r;
  logic                         last_w_r;
  logic                         blk_last_w_r;
  logic        [      TH_W-1:0] th_w_r;
  logic        [     POW_W-1:0] pow_w_r;

  logic signed [WORD_SUM_W-1:0] word_s_nxt   [NUM_CH];
  logic signed [WORD_ALT_W-1:0] word_a_nxt   [NUM_CH];
  logic        [   GROUP_W-1:0] group_nxt    [GROUPS];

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
    for (int g = 0; g < GROUPS; g++) begin
      group_nxt[g] = '0;
      for (int i = 0; i < 4; i++) begin
        logic [S_W-1:0] mag;
        mag          = s_r[4*g+i][S_W-1] ? S_W'(-s_r[4*g+i]) : S_W'(s_r[4*g+i]);
        group_nxt[g] = group_nxt[g] + GROUP_W'(mag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    word_s_r <= word_s_nxt;
    word_a_r <= word_a_nxt;
    group_r  <= group_nxt;
    th_w_r   <= th_s_r;
    pow_w_r  <= pow_s_r;
  end

  // accumulate, the sums are whole in the cycle after the last word
  logic signed [SUM_W-1:0] acc_s_r        [NUM_CH];
  logic signed [SUM_W-1:0] acc_a_r        [NUM_CH];
  logic        [  L_W-1:0] acc_l_r;
  logic        [ TH_W-1:0] th_acc_r;
  logic        [POW_W-1:0] pow_acc_r;
  logic                    done_r;
  logic                    blk_last_acc_r;

  logic        [  L_W-1:0] group_sum;

  always_comb begin
    group_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_sum = group_sum + L_W'(group_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      acc_s_r[c] <= (first_w_r ? '0 : acc_s_r[c]) + SUM_W'(word_s_r[c]);
      acc_a_r[c] <= (first_w_r ? '0 : acc_a_r[c]) + SUM_W'(word_a_r[c]);
    end
    acc_l_r   <= (first_w_r ? '0 : acc_l_r) + group_sum;
    th_acc_r  <= th_w_r;
    pow_acc_r <= pow_w_r;
  end

  // squares
  logic [ SQ_W-1:0] sq_s_r        [NUM_CH];
  logic [ SQ_W-1:0] sq_a_r        [NUM_CH];
  logic [LSQ_W-1:0] lsq_r;
  logic [ TH_W-1:0] th_sq_r;
  logic [POW_W-1:0] pow_sq_r;
  logic             sq_valid_r;
  logic             blk_last_sq_r;

  always_ff @(posedge i_clk) begin
    if (done_r) begin
      for (int c = 0; c < NUM_CH; c++) begin
        sq_s_r[c] <= SQ_W'(acc_s_r[c] * acc_s_r[c]);
        sq_a_r[c] <= SQ_W'(acc_a_r[c] * acc_a_r[c]);
      end
      lsq_r <= LSQ_W'(acc_l_r) * LSQ_W'(acc_l_r);
      th_sq_r <= th_acc_r;
      pow_sq_r <= pow_acc_r;
    end
  end

  // partial sums of squares and the threshold product in two halves
  logic [   PART_W-1:0] part_s_r        [PARTS];
  logic [   PART_W-1:0] part_a_r        [PARTS];
  logic [TH_PROD_W-1:0] th_low_r;
  logic [TH_PROD_W-1:0] th_high_r;
  logic                 loud_part_r;
  logic                 part_valid_r;
  logic                 blk_last_part_r;

  logic [   PART_W-1:0] part_s_nxt      [PARTS];
  logic [   PART_W-1:0] part_a_nxt      [PARTS];

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_s_nxt[p] = '0;
      part_a_nxt[p] = '0;
      for (int i = 0; i < 4; i++) begin
        if (4 * p + i < NUM_CH) begin
          part_s_nxt[p] = part_s_nxt[p] + PART_W'(sq_s_r[4*p+i]);
          part_a_nxt[p] = part_a_nxt[p] + PART_W'(sq_a_r[4*p+i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_s_r <= part_s_nxt;
    part_a_r <= part_a_nxt;
    loud_part_r <= lsq_r >= (LSQ_W'(pow_sq_r) << (2 * (LANE_W + SUB_WORDS_LOG2)));
    th_low_r <= TH_PROD_W'(th_sq_r) * TH_PROD_W'(lsq_r[LSQ_HALF_W-1:0]);
    th_high_r <= TH_PROD_W'(th_sq_r) * TH_PROD_W'(lsq_r[LSQ_W-1:LSQ_HALF_W]);
  end

  // totals
  logic [   MS_W-1:0] ms_r;
  logic [   MS_W-1:0] as_r;
  logic [BOUND_W-1:0] bound_r;
  logic               loud_r;
  logic               total_valid_r;
  logic               blk_last_total_r;

  logic [   MS_W-1:0] ms_nxt;
  logic [   MS_W-1:0] as_nxt;

  always_comb begin
    ms_nxt = '0;
    as_nxt = '0;
    for (int p = 0; p < PARTS; p++) begin
      ms_nxt = ms_nxt + MS_W'(part_s_r[p]);
      as_nxt = as_nxt + MS_W'(part_a_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    ms_r    <= ms_nxt;
    as_r    <= as_nxt;
    bound_r <= (BOUND_W'(th_high_r) << LSQ_HALF_W) + BOUND_W'(th_low_r);
    loud_r  <= loud_part_r;
  end

  // control beside the sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_s_r        <= 1'b0;
      last_s_r         <= 1'b0;
      blk_last_s_r     <= 1'b0;
      first_w_r        <= 1'b0;
      last_w_r         <= 1'b0;
      blk_last_w_r     <= 1'b0;
      done_r           <= 1'b0;
      blk_last_acc_r   <= 1'b0;
      sq_valid_r       <= 1'b0;
      blk_last_sq_r    <= 1'b0;
      part_valid_r     <= 1'b0;
      blk_last_part_r  <= 1'b0;
      total_valid_r    <= 1'b0;
      blk_last_total_r <= 1'b0;
    end else begin
      first_s_r        <= i_sub_first;
      last_s_r         <= i_sub_last;
      blk_last_s_r     <= i_blk_last;
      first_w_r        <= first_s_r;
      last_w_r         <= last_s_r;
      blk_last_w_r     <= blk_last_s_r;
      done_r           <= last_w_r;
      blk_last_acc_r   <= blk_last_w_r;
      sq_valid_r       <= done_r;
      blk_last_sq_r    <= blk_last_acc_r;
      part_valid_r     <= sq_valid_r;
      blk_last_part_r  <= blk_last_sq_r;
      total_valid_r    <= part_valid_r;
      blk_last_total_r <= blk_last_part_r;
    end
  end

  // verdict and the gate of the last three sub-blocks
  logic [BR_W-1:0] reasons;
  logic [     2:0] trip_hist_r;
  logic [BR_W-1:0] sub_or_r;

  always_comb begin
    logic [CMP_W-1:0] ms_scaled;
    logic [CMP_W-1:0] as_scaled;
    ms_scaled            = (CMP_W'(ms_r) << CH_W) << 15;
    as_scaled            = (CMP_W'(as_r) << CH_W) << 15;
    reasons              = '0;
    reasons[BR_TONE_DC]  = loud_r && ms_scaled > CMP_W'(bound_r);
    reasons[BR_TONE_ALT] = loud_r && as_scaled > CMP_W'(bound_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_hist_r     <= '0;
      sub_or_r        <= '0;
      o_blk_reasons   <= '0;
      o_verdict_valid <= 1'b0;
    end else begin
      o_verdict_valid <= total_valid_r;
      if (total_valid_r) begin
        trip_hist_r <= {trip_hist_r[1:0], |reasons};
        if (blk_last_total_r) begin
          sub_or_r      <= '0;
          o_blk_reasons <= sub_or_r | reasons;
        end else begin
          sub_or_r <= sub_or_r | reasons;
        end
      end
    end
  end

  assign o_gate = |trip_hist_r;

`ifndef SYNTHESIS
  localparam logic [CMP_W-1:0] SCALED_MAX = CMP_W'(1) << (2 * (L_W - 1));

  // one verdict per sub-block, seven cycles after its last word
  a_verdict_per_sub_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sub_last |-> ##7 o_verdict_valid);

  a_sub_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_s_r |-> i_sub_first);

  // products and totals are never cut
  a_totals_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r |-> (CMP_W'(ms_r) << CH_W) <= SCALED_MAX
                   && (CMP_W'(as_r) << CH_W) <= SCALED_MAX);
`endif

endmodule
