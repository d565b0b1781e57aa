module tic_loop_solve
  import tic_pkg::*;
  import tic_est_tables_pkg::*;
#(
    parameter  int NUM_CH = 8,
    localparam int MODES  = NUM_CH / 2,
    localparam int MODE_W = MODES > 1 ? $clog2(MODES) : 1,
    localparam int CH_W   = $clog2(NUM_CH)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_start,
    input  logic     [EST_HOLD_W-1:0]               i_hold_log2,
    output logic                                    o_sum_rd,
    output logic     [    MODE_W-1:0]               o_sum_mode,
    output est_sum_e                                o_sum_sel,
    input  logic     [ EST_SUM_W-1:0]               i_sum_data,
    output logic                                    o_busy,
    output logic                                    o_done,
    output logic     [    NUM_CH-1:0][EST_GE_W-1:0] o_ge,
    output logic     [    NUM_CH-1:0][EST_TE_W-1:0] o_te,
    output logic     [     MODES-1:0]               o_held,
    output logic                                    o_update
);

  // arithmetic widths
  localparam int OP_W = 32;
  localparam int PROD_W = 2 * OP_W;
  localparam int NORM_W = 32;
  localparam int PRE_W = NORM_W + 1;
  localparam int POS_W = 7;
  localparam int MAN_W = 25;
  localparam int REC_W = 24;
  localparam int LEAD_W = 6;
  localparam int K_W = 8;
  localparam int RND_W = 52;
  localparam int SHF_W = RND_W + OP_W;
  localparam int DFT_W = 51;
  localparam int TE_LO_W = 17;
  localparam int CNT_W = 7;
  localparam int TAG_STAGES = 5;

  // fixed shifts of the solve
  localparam int GROUPS = 3;
  localparam int GROUP_STEP = 8;
  localparam int NORM_LEAD = 29;
  localparam int NS_MIN = -NORM_LEAD - GROUP_STEP * (GROUPS - 1);
  localparam int MAN_SHIFT = 23;
  localparam int A_BIAS = 19;
  localparam int B_BIAS = 21;
  localparam int K_MIN = -32;
  localparam int K_MAX = 50;
  localparam int DFT_SHIFT = 14;
  localparam int TE_SHIFT = 16;
  localparam int TE_SCALE = 20861;
  localparam int TAB_SHIFT = 4 - CH_W;

  // phase lengths in cycles, less one
  localparam int SCAN_LAST = EST_SUMS + 1;
  localparam int LOAD_LAST = EST_SUMS + 2;
  localparam int AB_LAST = 8;
  localparam int DFT_LAST = 4 * NUM_CH + 3;
  localparam int ROUND_LAST = NUM_CH - 1;
  localparam int TE_LAST = 2 * NUM_CH + 3;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [K_W-1:0] shift_t;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_SCAN,
    PH_LEAD,
    PH_LOAD,
    PH_PROD,
    PH_AB,
    PH_DFT,
    PH_ROUND,
    PH_TE
  } phase_e;

  // products, a _P product is kept and the next _M product is subtracted from it
  typedef enum logic [4:0] {
    OP_D,
    OP_SS,
    OP_NARE_P,
    OP_NARE_M,
    OP_NAIM_P,
    OP_NAIM_M,
    OP_NBRE_P,
    OP_NBRE_M,
    OP_NBIM_P,
    OP_NBIM_M,
    OP_ARE,
    OP_AIM,
    OP_BRE,
    OP_BIM,
    OP_GAIN_DFT,
    OP_SKEW_DFT,
    OP_TE_LO,
    OP_TE_HI,
    OP_NONE
  } op_e;

  // differences of product pairs
  localparam int PAIR_DET = 0;
  localparam int PAIR_NARE = 1;
  localparam int PAIR_NAIM = 2;
  localparam int PAIR_NBRE = 3;
  localparam int PAIR_NBIM = 4;
  localparam int PAIRS = 5;

  // mode estimates
  localparam int AB_ARE = 0;
  localparam int AB_AIM = 1;
  localparam int AB_BRE = 2;
  localparam int AB_BIM = 3;
  localparam int AB_N = 4;

  function automatic logic [LEAD_W-1:0] lead_one(input logic [PROD_W-1:0] value);
    logic [LEAD_W-1:0] pos;
    pos = '0;
    for (int i = 0; i < PROD_W; i++) begin
      if (value[i]) begin
        pos = LEAD_W'(i);
      end
    end
    return pos;
  endfunction

  function automatic logic [PROD_W-1:0] magnitude(input prod_t value);
    return value[PROD_W-1] ? -value : value;
  endfunction

  // group of each sum, U and S0, V and S1, S2
  function automatic logic [1:0] group_of(input est_sum_e sel);
    case (sel)
      SUM_URE, SUM_UIM, SUM_S0: return 2'd0;
      SUM_VRE, SUM_VIM, SUM_S1: return 2'd1;
      default:                  return 2'd2;
    endcase
  endfunction

  // magnitude that a sum adds to the or of its group, S0 and S2 only when positive
  function automatic logic [PROD_W-1:0] group_mag(input prod_t value, input est_sum_e sel);
    if ((sel == SUM_S0 || sel == SUM_S2) && value[PROD_W-1]) begin
      return '0;
    end
    return magnitude(value);
  endfunction

  // sh(x, ns - 1) for ns in [NS_MIN, NS_MIN + 2^POS_W - 1], with pos = ns - NS_MIN
  function automatic logic signed [PRE_W-1:0] scale_sum(input prod_t value,
                                                        input logic [POS_W-1:0] pos);
    logic signed [PROD_W-NS_MIN:0] wide;
    wide = (PROD_W - NS_MIN + 1)'(value) <<< (1 - NS_MIN);
    return PRE_W'(wide >>> pos);
  endfunction

  // sh(x, lead - 23)
  function automatic logic signed [MAN_W-1:0] mantissa(input prod_t value,
                                                       input logic [LEAD_W-1:0] lead);
    logic signed [PROD_W+MAN_SHIFT-1:0] wide;
    wide = (PROD_W + MAN_SHIFT)'(value) <<< MAN_SHIFT;
    return MAN_W'(wide >>> lead);
  endfunction

  function automatic shift_t clamp_shift(input shift_t value);
    if (value < shift_t'(K_MIN)) begin
      return shift_t'(K_MIN);
    end
    if (value > shift_t'(K_MAX)) begin
      return shift_t'(K_MAX);
    end
    return value;
  endfunction

  // sat32(sh(x, k)) for k in [K_MIN, K_MAX]
  function automatic logic signed [OP_W-1:0] shift_sat(input logic signed [RND_W-1:0] value,
                                                       input shift_t amount);
    logic signed [SHF_W-1:0] wide;
    logic signed [SHF_W-1:0] shifted;
    wide    = SHF_W'(value) <<< OP_W;
    shifted = wide >>> (amount + shift_t'(OP_W));
    if (shifted[SHF_W-1:OP_W-1] == '0 || shifted[SHF_W-1:OP_W-1] == '1) begin
      return shifted[OP_W-1:0];
    end
    return shifted[SHF_W-1] ? {1'b1, {(OP_W - 1) {1'b0}}} : {1'b0, {(OP_W - 1) {1'b1}}};
  endfunction

  function automatic logic [2:0] pair_of(input op_e op);
    return 3'((op - OP_SS) >> 1);
  endfunction

  function automatic logic [1:0] estimate_of(input op_e op);
    return 2'(op - OP_ARE);
  endfunction

  function automatic logic signed [DFT_W-1:0] round_dft(input logic signed [DFT_W-1:0] value);
    return (value + (DFT_W'(1) <<< (DFT_SHIFT - 1))) >>> DFT_SHIFT;
  endfunction

  // sequencer
  phase_e                       phase_r;
  logic        [     CNT_W-1:0] count_r;
  logic        [    MODE_W-1:0] mode_r;
  logic        [EST_HOLD_W-1:0] hold_log2_r;
  logic                         last_mode;
  logic                         phase_end;
  logic                         done_r;

  // sum reads
  logic                         rd_valid_r;
  est_sum_e                     rd_sel_r;
  logic                         rd_scan_r;
  logic                         sum_valid_r;
  est_sum_e                     sum_sel_r;
  logic                         sum_scan_r;
  prod_t                        sum_r;

  // normalisation
  logic        [    PROD_W-1:0] group_or_r    [    GROUPS];
  logic        [    LEAD_W-1:0] group_lead_r  [    GROUPS];
  logic        [    GROUPS-1:0] group_zero_r;
  logic                         sums_zero_r;
  logic                         s0_neg_r;
  logic                         s2_neg_r;
  shift_t                       ns_cand       [    GROUPS];
  shift_t                       ns;
  logic        [     POS_W-1:0] pos_r         [    GROUPS];
  logic                         pre_valid_r;
  est_sum_e                     pre_sel_r;
  logic signed [     PRE_W-1:0] pre_r;
  logic signed [    NORM_W-1:0] norm_r        [  EST_SUMS];

  // multiplier issue and tags
  logic                         issue_valid;
  op_e                          issue_op;
  logic        [      CH_W-1:0] issue_ch;
  logic signed [      OP_W-1:0] operand_a;
  logic signed [      OP_W-1:0] operand_b;
  logic        [TAG_STAGES-1:0] tag_valid_r;
  op_e                          tag_op_r      [TAG_STAGES];
  logic        [      CH_W-1:0] tag_ch_r      [TAG_STAGES];
  prod_t                        prod;
  op_e                          prod_op;
  logic        [      CH_W-1:0] prod_ch;
  logic                         prod_valid;

  // determinant and numerators
  prod_t                        keep_r;
  prod_t                        d_r;
  prod_t                        pair_r        [     PAIRS];
  logic                         pair_wr_r;
  logic        [           2:0] pair_idx_r;
  logic                         det_info_r;
  logic        [    LEAD_W-1:0] det_lead_r;
  logic        [    LEAD_W-1:0] d_lead_r;
  logic                         det_pos_r;
  logic                         held_now;
  logic        [    PROD_W-1:0] or_a_r;
  logic        [    PROD_W-1:0] or_b_r;
  logic        [    LEAD_W-1:0] lead_a_r;
  logic        [    LEAD_W-1:0] lead_b_r;
  shift_t                       k_a_r;
  shift_t                       k_b_r;
  logic signed [     RND_W-1:0] half_a_r;
  logic signed [     RND_W-1:0] half_b_r;
  logic        [     MODES-1:0] held_r;
  logic        [     MODES-1:0] held_out_r;
  logic                         update_r;

  // one shifter for the determinant and the four numerators
  logic        [           2:0] mantissa_pair;
  logic        [    LEAD_W-1:0] mantissa_lead;
  logic signed [     MAN_W-1:0] mantissa_out;
  logic        [    PROD_W-1:0] pair_mag;

  // divider
  logic                         div_start;
  logic                         div_busy;
  logic                         div_done;
  logic        [     REC_W-1:0] div_quo;

  // mode estimates
  logic signed [     RND_W-1:0] rnd_r;
  logic signed [      OP_W-1:0] ab_r          [      AB_N];

  // inverse mode dft
  logic        [      CH_W-1:0] idx_r;
  logic        [           3:0] tab_idx;
  logic signed [      OP_W-1:0] cos_term;
  logic signed [      OP_W-1:0] sin_term;
  logic signed [     DFT_W-1:0] gsum_r        [    NUM_CH];
  logic signed [     DFT_W-1:0] tsum_r        [    NUM_CH];
  logic        [   TE_LO_W-1:0] te_lo_r;

  // phase control
  assign last_mode = mode_r == MODE_W'(MODES - 1);

  always_comb begin
    case (phase_r)
      PH_SCAN:  phase_end = count_r == CNT_W'(SCAN_LAST);
      PH_LOAD:  phase_end = count_r == CNT_W'(LOAD_LAST);
      PH_LEAD:  phase_end = 1'b1;
      PH_PROD:  phase_end = div_done;
      PH_AB:    phase_end = count_r == CNT_W'(AB_LAST);
      PH_DFT:   phase_end = count_r == CNT_W'(DFT_LAST);
      PH_ROUND: phase_end = count_r == CNT_W'(ROUND_LAST);
      PH_TE:    phase_end = count_r == CNT_W'(TE_LAST);
      default:  phase_end = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      count_r <= '0;
      mode_r  <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r  <= 1'b0;
      count_r <= count_r + 1'b1;
      if (phase_end) begin
        count_r <= '0;
      end
      case (phase_r)
        PH_IDLE: begin
          count_r <= '0;
          mode_r  <= '0;
          if (i_start) begin
            phase_r <= PH_SCAN;
          end
        end
        PH_SCAN:  if (phase_end) phase_r <= PH_LEAD;
        PH_LEAD:  phase_r <= PH_LOAD;
        PH_LOAD:  if (phase_end) phase_r <= PH_PROD;
        PH_PROD:  if (phase_end) phase_r <= PH_AB;
        PH_AB:    if (phase_end) phase_r <= PH_DFT;
        PH_DFT: begin
          if (phase_end) begin
            if (last_mode) begin
              phase_r <= PH_ROUND;
            end else begin
              phase_r <= PH_SCAN;
              mode_r  <= mode_r + 1'b1;
            end
          end
        end
        PH_ROUND: if (phase_end) phase_r <= PH_TE;
        PH_TE: begin
          if (phase_end) begin
            phase_r <= PH_IDLE;
            done_r  <= 1'b1;
          end
        end
        default:  phase_r <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_IDLE && i_start) begin
      hold_log2_r <= i_hold_log2;
    end
  end

  // sum reads, twice per mode, first for the leading one and then for the scaled sums
  assign o_sum_rd   = (phase_r == PH_SCAN || phase_r == PH_LOAD) && count_r < CNT_W'(EST_SUMS);
  assign o_sum_sel  = est_sum_e'(count_r[EST_SEL_W-1:0]);
  assign o_sum_mode = mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      sum_valid_r <= 1'b0;
      pre_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= o_sum_rd;
      sum_valid_r <= rd_valid_r;
      pre_valid_r <= sum_valid_r && !sum_scan_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_sel_r   <= o_sum_sel;
    rd_scan_r  <= phase_r == PH_SCAN;
    sum_sel_r  <= rd_sel_r;
    sum_scan_r <= rd_scan_r;
    sum_r      <= i_sum_data;

    if (phase_r == PH_IDLE || phase_r == PH_DFT) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_or_r[g] <= '0;
      end
    end else if (sum_valid_r && sum_scan_r) begin
      group_or_r[group_of(sum_sel_r)] <= group_or_r[group_of(sum_sel_r)] |
          group_mag(sum_r, sum_sel_r);
    end

    if (sum_valid_r && sum_scan_r && sum_sel_r == SUM_S0) begin
      s0_neg_r <= sum_r[PROD_W-1];
    end
    if (sum_valid_r && sum_scan_r && sum_sel_r == SUM_S2) begin
      s2_neg_r <= sum_r[PROD_W-1];
    end

    if (phase_r == PH_LEAD) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_lead_r[g] <= lead_one(group_or_r[g]);
        group_zero_r[g] <= group_or_r[g] == '0;
      end
    end
    sums_zero_r <= group_zero_r == '1;

    for (int g = 0; g < GROUPS; g++) begin
      pos_r[g] <= POS_W'(ns + shift_t'(GROUP_STEP * g - NS_MIN));
    end

    pre_sel_r <= sum_sel_r;
    pre_r     <= scale_sum(sum_r, pos_r[group_of(sum_sel_r)]);

    // rnd(x, n) is taken as (sh(x, n - 1) + 1) >>> 1, which holds for n <= 0 as well
    if (pre_valid_r) begin
      norm_r[pre_sel_r] <= NORM_W'((pre_r + PRE_W'(1)) >>> 1);
    end
  end

  // ns, where a group that is zero gives the lowest shift
  always_comb begin
    ns = shift_t'(NS_MIN);
    for (int g = 0; g < GROUPS; g++) begin
      ns_cand[g] = shift_t'(group_lead_r[g]) - shift_t'(NORM_LEAD + GROUP_STEP * g);
      if (!group_zero_r[g] && ns_cand[g] > ns) begin
        ns = ns_cand[g];
      end
    end
  end

  // issue selection
  always_comb begin
    issue_valid = 1'b0;
    issue_op    = OP_NONE;
    issue_ch    = '0;
    case (phase_r)
      PH_PROD: begin
        issue_valid = count_r <= CNT_W'(OP_NBIM_M);
        issue_op    = op_e'(count_r);
      end
      PH_AB: begin
        issue_valid = count_r < CNT_W'(AB_N);
        issue_op    = op_e'(OP_ARE + 5'(count_r[1:0]));
      end
      PH_DFT: begin
        issue_valid = count_r < CNT_W'(4 * NUM_CH);
        issue_op    = count_r[1] ? OP_SKEW_DFT : OP_GAIN_DFT;
        issue_ch    = count_r[CH_W+1:2];
      end
      PH_TE: begin
        issue_valid = count_r < CNT_W'(2 * NUM_CH);
        issue_op    = count_r[0] ? OP_TE_HI : OP_TE_LO;
        issue_ch    = count_r[CH_W:1];
      end
      default: ;
    endcase
  end

  // cos and sin of the channel's phase, times 2 below the top mode
  assign tab_idx = 4'(idx_r) << TAB_SHIFT;

  always_comb begin
    cos_term = OP_W'(EST_CW[tab_idx]);
    sin_term = OP_W'(EST_SW[tab_idx]);
    if (!last_mode) begin
      cos_term = cos_term <<< 1;
      sin_term = sin_term <<< 1;
    end
  end

  // operands
  always_comb begin
    operand_a = '0;
    operand_b = '0;
    case (issue_op)
      OP_D: begin
        operand_a = norm_r[SUM_S0];
        operand_b = norm_r[SUM_S2];
      end
      OP_SS: begin
        operand_a = norm_r[SUM_S1];
        operand_b = norm_r[SUM_S1];
      end
      OP_NARE_P: begin
        operand_a = norm_r[SUM_S2];
        operand_b = norm_r[SUM_URE];
      end
      OP_NARE_M: begin
        operand_a = norm_r[SUM_S1];
        operand_b = norm_r[SUM_VRE];
      end
      OP_NAIM_P: begin
        operand_a = norm_r[SUM_S2];
        operand_b = norm_r[SUM_UIM];
      end
      OP_NAIM_M: begin
        operand_a = norm_r[SUM_S1];
        operand_b = norm_r[SUM_VIM];
      end
      OP_NBRE_P: begin
        operand_a = norm_r[SUM_S0];
        operand_b = norm_r[SUM_VRE];
      end
      OP_NBRE_M: begin
        operand_a = norm_r[SUM_S1];
        operand_b = norm_r[SUM_URE];
      end
      OP_NBIM_P: begin
        operand_a = norm_r[SUM_S0];
        operand_b = norm_r[SUM_VIM];
      end
      OP_NBIM_M: begin
        operand_a = norm_r[SUM_S1];
        operand_b = norm_r[SUM_UIM];
      end
      OP_ARE, OP_AIM, OP_BRE, OP_BIM: begin
        operand_a = OP_W'(mantissa_out);
        operand_b = OP_W'(div_quo);
      end
      OP_GAIN_DFT: begin
        operand_a = count_r[0] ? ab_r[AB_AIM] : ab_r[AB_ARE];
        operand_b = count_r[0] ? -sin_term : cos_term;
      end
      OP_SKEW_DFT: begin
        operand_a = count_r[0] ? ab_r[AB_BIM] : ab_r[AB_BRE];
        operand_b = count_r[0] ? cos_term : sin_term;
      end
      OP_TE_LO: begin
        operand_a = OP_W'(tsum_r[issue_ch][TE_SHIFT-1:0]);
        operand_b = OP_W'(TE_SCALE);
      end
      OP_TE_HI: begin
        operand_a = OP_W'(tsum_r[issue_ch] >>> TE_SHIFT);
        operand_b = OP_W'(TE_SCALE);
      end
      default: ;
    endcase
  end

  // multiplier, the product appears four cycles after its issue
  tic_loop_solve_mul #(
      .OP_W(OP_W)
  ) u_mul (
      .i_clk (i_clk),
      .i_a   (operand_a),
      .i_b   (operand_b),
      .o_prod(prod)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[TAG_STAGES-2:0], issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_op_r[0] <= issue_op;
    tag_ch_r[0] <= issue_ch;
    for (int s = 1; s < TAG_STAGES; s++) begin
      tag_op_r[s] <= tag_op_r[s-1];
      tag_ch_r[s] <= tag_ch_r[s-1];
    end
  end

  assign prod_valid = tag_valid_r[3];
  assign prod_op    = tag_op_r[3];
  assign prod_ch    = tag_ch_r[3];

  // determinant and numerators
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_wr_r  <= 1'b0;
      det_info_r <= 1'b0;
    end else begin
      pair_wr_r  <= 1'b0;
      det_info_r <= pair_wr_r && pair_idx_r == 3'(PAIR_DET);
      if (prod_valid) begin
        case (prod_op)
          OP_SS, OP_NARE_M, OP_NAIM_M, OP_NBRE_M, OP_NBIM_M: pair_wr_r <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid) begin
      case (prod_op)
        OP_D: begin
          keep_r <= prod;
          d_r    <= prod;
        end
        OP_NARE_P, OP_NAIM_P, OP_NBRE_P, OP_NBIM_P: begin
          keep_r <= prod;
        end
        OP_SS, OP_NARE_M, OP_NAIM_M, OP_NBRE_M, OP_NBIM_M: begin
          pair_idx_r               <= pair_of(prod_op);
          pair_r[pair_of(prod_op)] <= keep_r - prod;
        end
        default: ;
      endcase
    end

    if (pair_wr_r && pair_idx_r == 3'(PAIR_DET)) begin
      det_lead_r <= lead_one(pair_r[PAIR_DET]);
      d_lead_r   <= lead_one(d_r);
      det_pos_r  <= !pair_r[PAIR_DET][PROD_W-1] && pair_r[PAIR_DET] != '0;
    end

    // or of the numerator magnitudes, whose leading one is that of the larger part
    if (phase_r == PH_LOAD) begin
      or_a_r <= PROD_W'(1);
      or_b_r <= PROD_W'(1);
    end else if (pair_wr_r && (pair_idx_r == 3'(PAIR_NARE) || pair_idx_r == 3'(PAIR_NAIM))) begin
      or_a_r <= or_a_r | pair_mag;
    end else if (pair_wr_r && (pair_idx_r == 3'(PAIR_NBRE) || pair_idx_r == 3'(PAIR_NBIM))) begin
      or_b_r <= or_b_r | pair_mag;
    end

    // shift amounts, settled long before the divider is done
    lead_a_r <= lead_one(or_a_r);
    lead_b_r <= lead_one(or_b_r);
    k_a_r    <= clamp_shift(shift_t'(det_lead_r) + shift_t'(A_BIAS) - shift_t'(lead_a_r));
    k_b_r    <= clamp_shift(shift_t'(det_lead_r) + shift_t'(B_BIAS) - shift_t'(lead_b_r));
    half_a_r <= k_a_r > 0 ? RND_W'(1) <<< (k_a_r - 1) : '0;
    half_b_r <= k_b_r > 0 ? RND_W'(1) <<< (k_b_r - 1) : '0;
  end

  // hold test
  // a negative S0 or S2 lies outside the range of its group and is tested before the shift
  assign held_now = sums_zero_r || s0_neg_r || s2_neg_r || norm_r[SUM_S0] <= 0 ||
      norm_r[SUM_S2] <= 0 || !det_pos_r || (7)'(det_lead_r) + (7)'(hold_log2_r) < (7)'(d_lead_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_out_r <= '0;
      update_r   <= 1'b0;
    end else if (phase_r == PH_ROUND) begin
      held_out_r <= held_r;
      update_r   <= held_r != '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_info_r) begin
      held_r[mode_r] <= held_now;
    end
  end

  // one shifter, the determinant during the products and the numerators at their issue
  always_comb begin
    mantissa_pair = 3'(PAIR_DET);
    mantissa_lead = det_lead_r;
    if (phase_r == PH_AB) begin
      mantissa_pair = 3'(PAIR_NARE) + 3'(count_r[1:0]);
      mantissa_lead = count_r[1] ? lead_b_r : lead_a_r;
    end
  end

  assign mantissa_out = mantissa(pair_r[mantissa_pair], mantissa_lead);
  assign pair_mag     = magnitude(pair_r[pair_idx_r]);
  assign div_start    = det_info_r;

  // reciprocal of the normalised determinant, whose leading one is forced so that a held mode
  // still hands the divider a legal denominator
  tic_loop_recip #(
      .REC_W(REC_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_den  (REC_W'(mantissa_out) | (REC_W'(1) << (REC_W - 1))),
      .o_busy (div_busy),
      .o_done (div_done),
      .o_quo  (div_quo)
  );

  // mode estimates, rounding add and then shift with saturation
  always_ff @(posedge i_clk) begin
    if (prod_valid && (prod_op == OP_ARE || prod_op == OP_AIM)) begin
      rnd_r <= RND_W'(prod) + half_a_r;
    end else if (prod_valid) begin
      rnd_r <= RND_W'(prod) + half_b_r;
    end

    if (tag_valid_r[4] && tag_op_r[4] >= OP_ARE && tag_op_r[4] <= OP_BIM) begin
      ab_r[estimate_of(tag_op_r[4])] <= '0;
      if (!held_r[mode_r]) begin
        ab_r[estimate_of(tag_op_r[4])] <= shift_sat(rnd_r, tag_op_r[4] <= OP_AIM ? k_a_r : k_b_r);
      end
    end
  end

  // inverse mode dft, the phase index steps by k from one channel to the next
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_AB) begin
      idx_r <= '0;
    end else if (phase_r == PH_DFT && issue_valid && count_r[1:0] == 2'd3) begin
      idx_r <= idx_r + CH_W'(mode_r) + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_IDLE && i_start) begin
      for (int c = 0; c < NUM_CH; c++) begin
        gsum_r[c] <= '0;
        tsum_r[c] <= '0;
      end
    end else if (phase_r == PH_ROUND) begin
      gsum_r[count_r[CH_W-1:0]] <= round_dft(gsum_r[count_r[CH_W-1:0]]);
      tsum_r[count_r[CH_W-1:0]] <= round_dft(tsum_r[count_r[CH_W-1:0]]);
    end else if (prod_valid && prod_op == OP_GAIN_DFT) begin
      gsum_r[prod_ch] <= gsum_r[prod_ch] + DFT_W'(prod);
    end else if (prod_valid && prod_op == OP_SKEW_DFT) begin
      tsum_r[prod_ch] <= tsum_r[prod_ch] + DFT_W'(prod);
    end else if (prod_valid && prod_op == OP_TE_HI) begin
      tsum_r[prod_ch] <= DFT_W'(prod) + DFT_W'(te_lo_r);
    end
  end

  // lower half of tb times the scale, rounded
  always_ff @(posedge i_clk) begin
    if (prod_valid && prod_op == OP_TE_LO) begin
      te_lo_r <= TE_LO_W'((prod + (prod_t'(1) <<< (TE_SHIFT - 1))) >>> TE_SHIFT);
    end
  end

  // outputs
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_ge[c] = gsum_r[c][EST_GE_W-1:0];
      o_te[c] = tsum_r[c][EST_TE_W-1:0];
    end
  end

  assign o_busy   = phase_r != PH_IDLE;
  assign o_done   = done_r;
  assign o_held   = held_out_r;
  assign o_update = update_r;

`ifndef SYNTHESIS
  // a busy flag that falls out of reset ends no run
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= i_rst_n;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_start_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> o_busy);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_done_ends_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy && $past(o_busy));

  a_run_ends_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && $fell(
      o_busy
  ) |-> o_done);

  a_read_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum_rd |-> o_busy);

  a_held_at_det :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !det_info_r |=> $stable(held_r));

  a_read_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum_rd |-> o_sum_sel <= SUM_S2);

  a_results_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy && !i_start |=> $stable(
      o_ge
  ) && $stable(
      o_te
  ) && $stable(
      o_held
  ) && $stable(
      o_update
  ));

  a_divider_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);

  a_divider_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> phase_r == PH_PROD);

  a_quotient_at_ab :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_AB |-> !div_busy);
`endif

endmodule
