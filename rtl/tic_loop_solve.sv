module tic_loop_solve
  import tic_pkg::*;
  import tic_est_tables_pkg::*;
#(
    parameter  int NUM_CH = 8,
    localparam int MODES  = NUM_CH / 2,
    localparam int MODE_W = MODES > 1 ? $clog2(MODES) : 1,
    localparam int CH_W   = $clog2(NUM_CH)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_start,
    input  logic          [EST_HOLD_W-1:0]               i_hold_log2,
    input  est_beat_ctx_t                                i_beat,
    output logic                                         o_sum_rd,
    output logic          [    MODE_W-1:0]               o_sum_mode,
    output est_sum_e                                     o_sum_sel,
    input  logic          [ EST_SUM_W-1:0]               i_sum_data,
    output logic                                         o_busy,
    output logic                                         o_done,
    output logic          [    NUM_CH-1:0][EST_GE_W-1:0] o_ge,
    output logic          [    NUM_CH-1:0][EST_TE_W-1:0] o_te,
    output logic          [     MODES-1:0]               o_held,
    output logic                                         o_update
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
  localparam int SLOT_W = 3;

  // beat row widths
  localparam int Q_W = 30;
  localparam int WM_W = 31;
  localparam int T_W = PROD_W + 16;
  localparam int COV_W = 98;
  localparam int LIMB_W = COV_W / 2;
  localparam int COV_LEAD_W = 7;
  localparam int ADD_W = PROD_W + 1;
  localparam int ADD_LEFT = 26;
  localparam int NQ_W = EST_BEAT_N_W + WM_W;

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

  // fixed shifts of the beat row
  localparam int Q_LEAD = 29;
  localparam int T_LEAD = 30;
  localparam int W_LEAD = 30;
  localparam int T_BIAS = 16;
  localparam int H_SHIFT = 16;
  localparam int HV_SHIFT = 6;
  localparam int S1_SHIFT = 6;
  localparam int S2_SHIFT = 12;
  localparam int UV_SHIFT = 24;
  localparam int STEADY_SHIFT = 3;
  localparam int STEADY_SCALE = 9;

  // phase lengths in cycles, less one
  localparam int BEAT_LAST = 60;
  localparam int SCAN_LAST = EST_SUMS + 2;
  localparam int LOAD_LAST = EST_SUMS + 3;
  localparam int AB_LAST = 8;
  localparam int DFT_LAST = 4 * NUM_CH + 3;
  localparam int ROUND_LAST = NUM_CH - 1;
  localparam int TE_LAST = 2 * NUM_CH + 3;

  // beat cycles in which each sum arrives, two after its read, and the divider starts
  localparam int BEAT_READS = 8;
  localparam int AT_BQ = 2;
  localparam int AT_S0 = 3;
  localparam int AT_BN = 4;
  localparam int AT_BPRE = 5;
  localparam int AT_BPIM = 6;
  localparam int AT_BTRE = 7;
  localparam int AT_BTIM = 8;
  localparam int AT_BTQ = 9;
  localparam int AT_DIV = 12;

  localparam int RE = 0;
  localparam int IM = 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [K_W-1:0] shift_t;
  typedef logic signed [COV_W-1:0] cov_t;
  typedef logic signed [ADD_W-1:0] add_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_BEAT,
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
  typedef enum logic [5:0] {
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
    OP_DEN,
    OP_PRE_HI,
    OP_PRE_LO,
    OP_PIM_HI,
    OP_PIM_LO,
    OP_NU_SQ,
    OP_W_NU,
    OP_W_NU_SQ,
    OP_N_TRE,
    OP_N_TIM,
    OP_ZRE,
    OP_ZIM,
    OP_HRE,
    OP_HIM,
    OP_HVRE,
    OP_HVIM,
    OP_URE,
    OP_UIM,
    OP_VRE,
    OP_VIM,
    OP_N_TQ,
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

  function automatic logic [COV_LEAD_W-1:0] lead_cov(input logic [COV_W-1:0] value);
    logic [COV_LEAD_W-1:0] pos;
    pos = '0;
    for (int i = 0; i < COV_W; i++) begin
      if (value[i]) begin
        pos = COV_LEAD_W'(i);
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

  function automatic logic signed [MAN_W-1:0] cov_mantissa(input cov_t value,
                                                           input logic [COV_LEAD_W-1:0] lead);
    logic signed [COV_W+MAN_SHIFT-1:0] wide;
    wide = (COV_W + MAN_SHIFT)'(value) <<< MAN_SHIFT;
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

  // sh(x, k) for k in [-ADD_LEFT, 24], clamped to ADD_W bits, which changes no sat64(X + dX)
  function automatic add_t shift_addend(input prod_t value, input shift_t amount);
    logic signed [PROD_W+ADD_LEFT-1:0] wide;
    logic signed [PROD_W+ADD_LEFT-1:0] shifted;
    wide    = (PROD_W + ADD_LEFT)'(value) <<< ADD_LEFT;
    shifted = wide >>> (amount + shift_t'(ADD_LEFT));
    if (shifted[PROD_W+ADD_LEFT-1:ADD_W-1] == '0 || shifted[PROD_W+ADD_LEFT-1:ADD_W-1] == '1) begin
      return shifted[ADD_W-1:0];
    end
    return shifted[PROD_W+ADD_LEFT-1] ? {1'b1, {(ADD_W - 1) {1'b0}}} : {1'b0, {(ADD_W - 1) {1'b1}}};
  endfunction

  // sat64(x + d)
  function automatic prod_t add_sat(input prod_t value, input add_t addend);
    logic signed [ADD_W:0] sum;
    sum = (ADD_W + 1)'(value) + (ADD_W + 1)'(addend);
    if (sum[ADD_W:PROD_W-1] == '0 || sum[ADD_W:PROD_W-1] == '1) begin
      return sum[PROD_W-1:0];
    end
    return sum[ADD_W] ? {1'b1, {(PROD_W - 1) {1'b0}}} : {1'b0, {(PROD_W - 1) {1'b1}}};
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

  // beat products of the imaginary part
  function automatic logic imaginary(input op_e op);
    case (op)
      OP_PIM_HI, OP_PIM_LO, OP_N_TIM, OP_ZIM, OP_HIM, OP_HVIM, OP_UIM, OP_VIM: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // beat reads in order, BQ first for the shift s and S0 second for the weight
  function automatic est_sum_e beat_sel(input logic [CNT_W-1:0] count);
    case (count)
      CNT_W'(0): return SUM_BQ;
      CNT_W'(1): return SUM_S0;
      CNT_W'(2): return SUM_BN;
      CNT_W'(3): return SUM_BPRE;
      CNT_W'(4): return SUM_BPIM;
      CNT_W'(5): return SUM_BTRE;
      CNT_W'(6): return SUM_BTIM;
      default:   return SUM_BTQ;
    endcase
  endfunction

  // beat products by issue cycle, each issued when its operands have settled
  function automatic op_e beat_op(input logic [CNT_W-1:0] count);
    case (count)
      CNT_W'(5):  return OP_DEN;
      CNT_W'(6):  return OP_PRE_HI;
      CNT_W'(7):  return OP_PRE_LO;
      CNT_W'(8):  return OP_PIM_HI;
      CNT_W'(9):  return OP_PIM_LO;
      CNT_W'(10): return OP_NU_SQ;
      CNT_W'(11): return OP_W_NU;
      CNT_W'(12): return OP_N_TQ;
      CNT_W'(13): return OP_N_TRE;
      CNT_W'(14): return OP_N_TIM;
      CNT_W'(15): return OP_W_NU_SQ;
      CNT_W'(37): return OP_ZRE;
      CNT_W'(38): return OP_ZIM;
      CNT_W'(43): return OP_HRE;
      CNT_W'(44): return OP_HIM;
      CNT_W'(49): return OP_HVRE;
      CNT_W'(50): return OP_HVIM;
      CNT_W'(51): return OP_URE;
      CNT_W'(52): return OP_UIM;
      CNT_W'(55): return OP_VRE;
      CNT_W'(56): return OP_VIM;
      default:    return OP_NONE;
    endcase
  endfunction

  // sequencer
  phase_e                          phase_r;
  logic        [        CNT_W-1:0] count_r;
  logic        [       MODE_W-1:0] mode_r;
  logic        [   EST_HOLD_W-1:0] hold_log2_r;
  logic                            last_mode;
  logic                            phase_end;
  logic                            done_r;

  // sum reads
  logic                            beat_rd;
  logic                            mode_rd;
  logic                            rd_valid_r;
  est_sum_e                        rd_sel_r;
  logic                            rd_scan_r;
  logic                            raw_valid_r;
  est_sum_e                        raw_sel_r;
  logic                            raw_scan_r;
  prod_t                           raw_r;
  add_t                            addend_r;
  logic                            sum_valid_r;
  est_sum_e                        sum_sel_r;
  logic                            sum_scan_r;
  prod_t                           sum_r;

  // beat context and the sums of the row
  logic                            beat_valid_r;
  logic        [       MODE_W-1:0] row_mode_r;
  logic                            mirror_r;
  logic        [EST_BEAT_FQ_W-1:0] freq_r;
  logic        [ EST_BEAT_F_W-1:0] factor_r;
  logic                            unused_bin;
  logic                            row_on_r;
  prod_t                           bq_r;
  logic        [       LEAD_W-1:0] bq_lead_r;
  logic                            bq_pos_r;
  logic        [       LEAD_W-1:0] s_r;
  logic        [          Q_W-1:0] q_r;
  prod_t                           w_r;
  logic        [       LEAD_W-1:0] w_lead_r;
  logic                            w_pos_r;
  logic        [       LEAD_W-1:0] ew_r;
  logic        [         WM_W-1:0] wm_r;
  logic        [ EST_BEAT_N_W-1:0] bn_r;
  prod_t                           p_r            [         2];
  prod_t                           bt_r           [         2];
  prod_t                           t_r            [         2];
  logic        [       LEAD_W-1:0] t_right;
  logic        [       LEAD_W-1:0] t_left;
  logic        [       PROD_W-1:0] t_or_r;
  logic        [       LEAD_W-1:0] t_lead_r;
  logic        [   COV_LEAD_W-1:0] t_lo;
  logic        [       LEAD_W-1:0] et_r;
  logic signed [         OP_W-1:0] tm_r           [         2];

  // steadiness, 8 BN um 2^eu against 9 q' q'
  prod_t                           btq_r;
  logic        [       LEAD_W-1:0] btq_lead_r;
  logic                            btq_neg_r;
  logic        [   COV_LEAD_W-1:0] u_lo;
  logic        [       LEAD_W-1:0] eu_r;
  logic        [         WM_W-1:0] um_r;
  logic        [         NQ_W-1:0] nq_r;
  logic        [       LEAD_W-1:0] nq_lead_r;
  logic        [   COV_LEAD_W-1:0] left_shift;
  logic        [       PROD_W-1:0] left_r;
  logic                            left_over_r;
  logic        [       PROD_W-1:0] right_r;
  logic                            steady_r;

  // p' q' as a high word of 64 bits over a low word of 32
  prod_t                           pq_hi_part_r   [         2];
  prod_t                           pq_lo_part_r   [         2];
  prod_t                           pq_hi_r        [         2];
  logic        [         OP_W-1:0] pq_lo_r        [         2];

  // cov = BN tm 2^et - p' q', in two limbs with the carry taken a cycle later
  logic                            cov_in_r;
  logic                            cov_in_im_r;
  cov_t                            cov_in_value_r;
  cov_t                            pq;
  logic                            diff_r;
  logic                            diff_im_r;
  logic        [       LIMB_W-1:0] diff_lo_r;
  logic        [       LIMB_W-1:0] diff_hi_r;
  logic                            diff_borrow_r;
  logic                            neg_r;
  cov_t                            cov_r          [         2];
  cov_t                            cov_out_r;
  logic        [         LIMB_W:0] neg_lo;
  logic                            mag_r;
  logic        [       LIMB_W-1:0] mag_lo_r;
  logic        [       LIMB_W-1:0] mag_hi_r;
  logic                            mag_carry_r;
  logic                            or_r;
  logic        [        COV_W-1:0] mag_value_r;
  logic        [        COV_W-1:0] cov_or_r;
  logic        [   COV_LEAD_W-1:0] cov_lead_r;
  logic signed [        MAN_W-1:0] cm_r           [         2];

  // z, h and hv
  prod_t                           den_r;
  logic        [       LEAD_W-1:0] den_lead_r;
  logic        [        REC_W-1:0] den_norm_r;
  shift_t                          k_z_r;
  logic signed [        RND_W-1:0] half_z_r;
  logic signed [         OP_W-1:0] nu;
  logic signed [         OP_W-1:0] nu_sq_r;
  logic signed [         OP_W-1:0] z_r            [         2];
  logic signed [         OP_W-1:0] h_r            [         2];
  logic signed [         OP_W-1:0] hv_r           [         2];
  add_t                            add_r          [  EST_SUMS];

  // normalisation
  logic        [       PROD_W-1:0] group_or_r     [    GROUPS];
  logic        [       LEAD_W-1:0] group_lead_r   [    GROUPS];
  logic        [       GROUPS-1:0] group_zero_r;
  logic                            sums_zero_r;
  logic                            s0_neg_r;
  logic                            s2_neg_r;
  shift_t                          ns_cand        [    GROUPS];
  shift_t                          ns;
  logic        [        POS_W-1:0] pos_r          [    GROUPS];
  logic                            pre_valid_r;
  slot_t                           pre_sel_r;
  logic signed [        PRE_W-1:0] pre_r;
  logic signed [       NORM_W-1:0] norm_r         [  EST_SUMS];

  // multiplier issue and tags
  logic                            issue_valid;
  op_e                             issue_op;
  logic        [         CH_W-1:0] issue_ch;
  logic signed [         OP_W-1:0] operand_a;
  logic signed [         OP_W-1:0] operand_b;
  logic        [   TAG_STAGES-1:0] tag_valid_r;
  op_e                             tag_op_r       [TAG_STAGES];
  logic        [         CH_W-1:0] tag_ch_r       [TAG_STAGES];
  prod_t                           prod;
  op_e                             prod_op;
  logic        [         CH_W-1:0] prod_ch;
  logic                            prod_valid;

  // determinant and numerators
  prod_t                           keep_r;
  prod_t                           d_r;
  prod_t                           pair_r         [     PAIRS];
  logic                            pair_wr_r;
  logic        [              2:0] pair_idx_r;
  logic                            det_info_r;
  logic        [       LEAD_W-1:0] det_lead_r;
  logic        [       LEAD_W-1:0] d_lead_r;
  logic                            det_pos_r;
  logic                            held_now;
  logic        [       PROD_W-1:0] or_a_r;
  logic        [       PROD_W-1:0] or_b_r;
  logic        [       LEAD_W-1:0] lead_a_r;
  logic        [       LEAD_W-1:0] lead_b_r;
  shift_t                          k_a_r;
  shift_t                          k_b_r;
  logic signed [        RND_W-1:0] half_a_r;
  logic signed [        RND_W-1:0] half_b_r;
  logic        [        MODES-1:0] held_r;
  logic        [        MODES-1:0] held_out_r;
  logic                            update_r;

  // one shifter for the determinant and the four numerators
  logic        [              2:0] mantissa_pair;
  logic        [       LEAD_W-1:0] mantissa_lead;
  logic signed [        MAN_W-1:0] mantissa_out;
  logic        [       PROD_W-1:0] pair_mag;

  // divider
  logic                            div_start;
  logic        [        REC_W-1:0] div_den;
  logic                            div_busy;
  logic                            div_done;
  logic        [        REC_W-1:0] div_quo;

  // rounded products
  logic signed [        RND_W-1:0] round_half;
  shift_t                          round_k;
  logic signed [        RND_W-1:0] rnd_r;
  logic signed [         OP_W-1:0] rounded;
  logic signed [         OP_W-1:0] ab_r           [      AB_N];

  // inverse mode dft
  logic        [         CH_W-1:0] idx_r;
  logic        [              3:0] tab_idx;
  logic signed [         OP_W-1:0] cos_term;
  logic signed [         OP_W-1:0] sin_term;
  logic signed [        DFT_W-1:0] gsum_r         [    NUM_CH];
  logic signed [        DFT_W-1:0] tsum_r         [    NUM_CH];
  logic        [      TE_LO_W-1:0] te_lo_r;

  // phase control
  assign last_mode = mode_r == MODE_W'(MODES - 1);

  always_comb begin
    case (phase_r)
      PH_BEAT:  phase_end = count_r == CNT_W'(BEAT_LAST);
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
            phase_r <= PH_BEAT;
          end
        end
        PH_BEAT:  if (phase_end) phase_r <= PH_SCAN;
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
      hold_log2_r  <= i_hold_log2;
      beat_valid_r <= i_beat.valid;
      row_mode_r   <= MODE_W'(i_beat.mode - 1'b1);
      mirror_r     <= i_beat.mirror;
      freq_r       <= i_beat.freq;
      factor_r     <= i_beat.factor;
    end
  end

  // the bin of the line plays no part in the row
  assign unused_bin = ^i_beat.bin;

  // sum reads, the beat sums once and then every mode twice, first for the leading one and then
  // for the scaled sums
  assign beat_rd = phase_r == PH_BEAT && beat_valid_r && count_r < CNT_W'(BEAT_READS);
  assign mode_rd = (phase_r == PH_SCAN || phase_r == PH_LOAD) && count_r < CNT_W'(EST_SUMS);
  assign o_sum_rd = beat_rd || mode_rd;
  assign o_sum_sel = phase_r == PH_BEAT ? beat_sel(count_r) : est_sum_e'(count_r[EST_SEL_W-1:0]);
  assign o_sum_mode = phase_r == PH_BEAT ? row_mode_r : mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      raw_valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
      pre_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= mode_rd;
      raw_valid_r <= rd_valid_r;
      sum_valid_r <= raw_valid_r;
      pre_valid_r <= sum_valid_r && !sum_scan_r;
    end
  end

  // the row enters the sums of its mode as they are read, in a stage of its own
  always_ff @(posedge i_clk) begin
    rd_sel_r   <= o_sum_sel;
    rd_scan_r  <= phase_r == PH_SCAN;
    raw_sel_r  <= rd_sel_r;
    raw_scan_r <= rd_scan_r;
    raw_r      <= i_sum_data;
    addend_r   <= '0;
    if (row_on_r && mode_r == row_mode_r && rd_sel_r <= SUM_S2) begin
      addend_r <= add_r[SLOT_W'(rd_sel_r)];
    end
    sum_sel_r  <= raw_sel_r;
    sum_scan_r <= raw_scan_r;
    sum_r      <= add_sat(raw_r, addend_r);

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

    pre_sel_r <= SLOT_W'(sum_sel_r);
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

  // beat sums as they arrive
  always_ff @(posedge i_clk) begin
    if (phase_r == PH_BEAT) begin
      case (count_r)
        CNT_W'(AT_BQ): begin
          bq_r      <= raw_r;
          bq_lead_r <= lead_one(raw_r);
          bq_pos_r  <= !raw_r[PROD_W-1] && raw_r != '0;
        end
        CNT_W'(AT_S0): begin
          w_r      <= raw_r;
          w_lead_r <= lead_one(raw_r);
          w_pos_r  <= !raw_r[PROD_W-1] && raw_r != '0;
        end
        CNT_W'(AT_BN):   bn_r <= raw_r[EST_BEAT_N_W-1:0];
        CNT_W'(AT_BPRE): p_r[RE] <= raw_r >>> s_r;
        CNT_W'(AT_BPIM): p_r[IM] <= raw_r >>> s_r;
        CNT_W'(AT_BTRE): begin
          bt_r[RE] <= raw_r;
          t_r[RE]  <= raw_r >>> t_right;
        end
        CNT_W'(AT_BTIM): begin
          bt_r[IM] <= raw_r;
          t_r[IM]  <= raw_r >>> t_right;
        end
        CNT_W'(AT_BTQ): begin
          btq_r      <= raw_r;
          btq_lead_r <= lead_one(raw_r);
          btq_neg_r  <= raw_r[PROD_W-1];
        end
        default:         ;
      endcase
    end
  end

  // t = sh(BT, 2 s - 16) is kept as t_r shifted right by the positive part of 2 s - 16, and
  // its left shift enters through the leading one
  assign t_right = s_r > LEAD_W'(T_BIAS / 2) ? LEAD_W'(2 * s_r - T_BIAS) : '0;
  assign t_left = s_r < LEAD_W'(T_BIAS / 2) ? LEAD_W'(T_BIAS - 2 * s_r) : '0;
  assign t_lo = t_or_r == '0 ? '0 : COV_LEAD_W'(t_lead_r) + COV_LEAD_W'(t_left);

  // lo(u) + 2 s from the leading one of BTq, where a BTq or a u of 0 stays below 2 s + 30
  assign u_lo = COV_LEAD_W'(btq_lead_r) + COV_LEAD_W'(T_BIAS);
  assign left_shift = COV_LEAD_W'(eu_r) + COV_LEAD_W'(STEADY_SHIFT);

  // scalars of the row, settled in this order before their first use
  always_ff @(posedge i_clk) begin
    s_r      <= bq_lead_r > LEAD_W'(Q_LEAD) ? bq_lead_r - LEAD_W'(Q_LEAD) : '0;
    q_r      <= Q_W'(bq_r >> s_r);
    ew_r     <= w_lead_r > LEAD_W'(W_LEAD) ? w_lead_r - LEAD_W'(W_LEAD) : '0;
    wm_r     <= WM_W'(w_r >> ew_r);
    row_on_r <= beat_valid_r && bq_pos_r && w_pos_r && bn_r >= EST_BEAT_N_W'(2) && steady_r;

    t_or_r   <= magnitude(t_r[RE]) | magnitude(t_r[IM]);
    t_lead_r <= lead_one(t_or_r);
    et_r     <= t_lo > COV_LEAD_W'(T_LEAD) ? LEAD_W'(t_lo - COV_LEAD_W'(T_LEAD)) : '0;
    for (int i = 0; i < 2; i++) begin
      tm_r[i]    <= OP_W'(T_W'(bt_r[i]) <<< T_BIAS >>> (COV_LEAD_W'(2 * s_r) + COV_LEAD_W'(et_r)));
      pq_hi_r[i] <= pq_hi_part_r[i] + (pq_lo_part_r[i] >>> OP_W);
      pq_lo_r[i] <= pq_lo_part_r[i][OP_W-1:0];
      cm_r[i]    <= cov_mantissa(cov_r[i], cov_lead_r);
    end

    eu_r <= u_lo > COV_LEAD_W'(2 * s_r) + COV_LEAD_W'(T_LEAD) ?
        LEAD_W'(u_lo - COV_LEAD_W'(2 * s_r) - COV_LEAD_W'(T_LEAD)) : '0;
    um_r <= WM_W'(T_W'(btq_r) <<< T_BIAS >>> (COV_LEAD_W'(2 * s_r) + COV_LEAD_W'(eu_r)));

    // the left side is kept to 64 bits, because one whose leading one reaches 2^64 is larger
    // than 9 q' q' and is not steady either way
    nq_lead_r <= lead_one(PROD_W'(nq_r));
    left_r <= PROD_W'(nq_r) << left_shift;
    left_over_r <= nq_r != '0 && COV_LEAD_W'(nq_lead_r) + left_shift >= COV_LEAD_W'(PROD_W);
    right_r <= PROD_W'(den_r) * PROD_W'(STEADY_SCALE);

    // a negative BTq gives a negative left side, which counts as steady
    steady_r <= btq_neg_r || (!left_over_r && left_r < right_r);

    den_lead_r <= lead_one(den_r);
    den_norm_r <= REC_W'(mantissa(den_r, den_lead_r)) | (REC_W'(1) << (REC_W - 1));
    k_z_r <= clamp_shift(shift_t'(den_lead_r) + shift_t'(MAN_SHIFT) - shift_t'(cov_lead_r));
    half_z_r <= k_z_r > 0 ? RND_W'(1) <<< (k_z_r - 1) : '0;

    add_r[SLOT_W'(SUM_S0)] <= ADD_W'(w_r);
  end

  assign nu = mirror_r ? OP_W'(freq_r) : -OP_W'(freq_r);

  // cov of both parts, one part per cycle through the limbs
  assign pq = cov_t'(signed'({pq_hi_r[cov_in_im_r], pq_lo_r[cov_in_im_r]}));
  assign neg_lo = {1'b0, ~cov_out_r[LIMB_W-1:0]} + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cov_in_r <= 1'b0;
      diff_r   <= 1'b0;
      neg_r    <= 1'b0;
      mag_r    <= 1'b0;
      or_r     <= 1'b0;
    end else begin
      cov_in_r <= prod_valid && (prod_op == OP_N_TRE || prod_op == OP_N_TIM);
      diff_r   <= cov_in_r;
      neg_r    <= diff_r;
      mag_r    <= neg_r;
      or_r     <= mag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cov_in_im_r    <= prod_op == OP_N_TIM;
    cov_in_value_r <= cov_t'(prod) <<< et_r;

    diff_im_r <= cov_in_im_r;
    {diff_borrow_r, diff_lo_r} <= {1'b0, cov_in_value_r[LIMB_W-1:0]} - {1'b0, pq[LIMB_W-1:0]};
    diff_hi_r <= cov_in_value_r[COV_W-1:LIMB_W] - pq[COV_W-1:LIMB_W];

    cov_out_r <= {diff_hi_r - LIMB_W'(diff_borrow_r), diff_lo_r};
    if (diff_r) begin
      cov_r[diff_im_r] <= {diff_hi_r - LIMB_W'(diff_borrow_r), diff_lo_r};
    end

    // magnitude, the low limb negated first
    {mag_carry_r, mag_lo_r} <= {1'b0, cov_out_r[LIMB_W-1:0]};
    mag_hi_r <= cov_out_r[COV_W-1:LIMB_W];
    if (cov_out_r[COV_W-1]) begin
      {mag_carry_r, mag_lo_r} <= neg_lo;
      mag_hi_r <= ~cov_out_r[COV_W-1:LIMB_W];
    end
    mag_value_r <= {mag_hi_r + LIMB_W'(mag_carry_r), mag_lo_r};

    if (phase_r == PH_IDLE) begin
      cov_or_r <= COV_W'(1);
    end else if (or_r) begin
      cov_or_r <= cov_or_r | mag_value_r;
    end
    cov_lead_r <= lead_cov(cov_or_r);
  end

  // issue selection
  always_comb begin
    issue_valid = 1'b0;
    issue_op    = OP_NONE;
    issue_ch    = '0;
    case (phase_r)
      PH_BEAT: begin
        issue_op    = beat_op(count_r);
        issue_valid = issue_op != OP_NONE;
      end
      PH_PROD: begin
        issue_valid = count_r <= CNT_W'(OP_NBIM_M);
        issue_op    = op_e'(count_r);
      end
      PH_AB: begin
        issue_valid = count_r < CNT_W'(AB_N);
        issue_op    = op_e'(OP_ARE + 6'(count_r[1:0]));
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
        operand_a = norm_r[SLOT_W'(SUM_S0)];
        operand_b = norm_r[SLOT_W'(SUM_S2)];
      end
      OP_SS: begin
        operand_a = norm_r[SLOT_W'(SUM_S1)];
        operand_b = norm_r[SLOT_W'(SUM_S1)];
      end
      OP_NARE_P: begin
        operand_a = norm_r[SLOT_W'(SUM_S2)];
        operand_b = norm_r[SLOT_W'(SUM_URE)];
      end
      OP_NARE_M: begin
        operand_a = norm_r[SLOT_W'(SUM_S1)];
        operand_b = norm_r[SLOT_W'(SUM_VRE)];
      end
      OP_NAIM_P: begin
        operand_a = norm_r[SLOT_W'(SUM_S2)];
        operand_b = norm_r[SLOT_W'(SUM_UIM)];
      end
      OP_NAIM_M: begin
        operand_a = norm_r[SLOT_W'(SUM_S1)];
        operand_b = norm_r[SLOT_W'(SUM_VIM)];
      end
      OP_NBRE_P: begin
        operand_a = norm_r[SLOT_W'(SUM_S0)];
        operand_b = norm_r[SLOT_W'(SUM_VRE)];
      end
      OP_NBRE_M: begin
        operand_a = norm_r[SLOT_W'(SUM_S1)];
        operand_b = norm_r[SLOT_W'(SUM_URE)];
      end
      OP_NBIM_P: begin
        operand_a = norm_r[SLOT_W'(SUM_S0)];
        operand_b = norm_r[SLOT_W'(SUM_VIM)];
      end
      OP_NBIM_M: begin
        operand_a = norm_r[SLOT_W'(SUM_S1)];
        operand_b = norm_r[SLOT_W'(SUM_UIM)];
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
      OP_DEN: begin
        operand_a = OP_W'(q_r);
        operand_b = OP_W'(q_r);
      end
      // p' q' from the signed upper word and the lower word taken as signed, whose sign is put
      // back when the upper product is kept
      OP_PRE_HI, OP_PIM_HI: begin
        operand_a = p_r[imaginary(issue_op)][PROD_W-1:OP_W];
        operand_b = OP_W'(q_r);
      end
      OP_PRE_LO, OP_PIM_LO: begin
        operand_a = p_r[imaginary(issue_op)][OP_W-1:0];
        operand_b = OP_W'(q_r);
      end
      OP_NU_SQ: begin
        operand_a = nu;
        operand_b = nu;
      end
      OP_W_NU: begin
        operand_a = OP_W'(wm_r);
        operand_b = nu;
      end
      OP_W_NU_SQ: begin
        operand_a = OP_W'(wm_r);
        operand_b = nu_sq_r;
      end
      OP_N_TRE, OP_N_TIM: begin
        operand_a = tm_r[imaginary(issue_op)];
        operand_b = OP_W'(bn_r);
      end
      OP_N_TQ: begin
        operand_a = OP_W'(um_r);
        operand_b = OP_W'(bn_r);
      end
      OP_ZRE, OP_ZIM: begin
        operand_a = OP_W'(cm_r[imaginary(issue_op)]);
        operand_b = OP_W'(div_quo);
      end
      OP_HRE, OP_HIM: begin
        operand_a = z_r[imaginary(issue_op)];
        operand_b = OP_W'(factor_r);
      end
      // the imaginary part of nu conj(H) is -fq Him in either case
      OP_HVRE: begin
        operand_a = h_r[RE];
        operand_b = nu;
      end
      OP_HVIM: begin
        operand_a = h_r[IM];
        operand_b = -OP_W'(freq_r);
      end
      // the mirror negates wm rather than Him, which can be -2^31
      OP_URE: begin
        operand_a = h_r[RE];
        operand_b = OP_W'(wm_r);
      end
      OP_UIM: begin
        operand_a = h_r[IM];
        operand_b = mirror_r ? -OP_W'(wm_r) : OP_W'(wm_r);
      end
      OP_VRE, OP_VIM: begin
        operand_a = hv_r[imaginary(issue_op)];
        operand_b = OP_W'(wm_r);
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

  // beat products
  always_ff @(posedge i_clk) begin
    if (prod_valid) begin
      case (prod_op)
        OP_DEN: den_r <= prod;
        OP_N_TQ: nq_r <= NQ_W'(prod);
        OP_PRE_HI: pq_hi_part_r[RE] <= prod + (p_r[RE][OP_W-1] ? PROD_W'(q_r) : '0);
        OP_PIM_HI: pq_hi_part_r[IM] <= prod + (p_r[IM][OP_W-1] ? PROD_W'(q_r) : '0);
        OP_PRE_LO: pq_lo_part_r[RE] <= prod;
        OP_PIM_LO: pq_lo_part_r[IM] <= prod;
        OP_NU_SQ: nu_sq_r <= prod[OP_W-1:0];
        OP_W_NU: add_r[SLOT_W'(SUM_S1)] <= shift_addend(prod, shift_t'(S1_SHIFT) - shift_t'(ew_r));
        OP_W_NU_SQ:
        add_r[SLOT_W'(SUM_S2)] <= shift_addend(prod, shift_t'(S2_SHIFT) - shift_t'(ew_r));
        OP_URE: add_r[SLOT_W'(SUM_URE)] <= shift_addend(prod, shift_t'(UV_SHIFT) - shift_t'(ew_r));
        OP_UIM: add_r[SLOT_W'(SUM_UIM)] <= shift_addend(prod, shift_t'(UV_SHIFT) - shift_t'(ew_r));
        OP_VRE: add_r[SLOT_W'(SUM_VRE)] <= shift_addend(prod, shift_t'(UV_SHIFT) - shift_t'(ew_r));
        OP_VIM: add_r[SLOT_W'(SUM_VIM)] <= shift_addend(prod, shift_t'(UV_SHIFT) - shift_t'(ew_r));
        default: ;
      endcase
    end
  end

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
  assign held_now = sums_zero_r || s0_neg_r || s2_neg_r || norm_r[SLOT_W'(SUM_S0)] <= 0 ||
      norm_r[SLOT_W'(SUM_S2)] <= 0 || !det_pos_r ||
      (7)'(det_lead_r) + (7)'(hold_log2_r) < (7)'(d_lead_r);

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
  assign pair_mag = magnitude(pair_r[pair_idx_r]);

  // reciprocal of den in the beat phase and of the normalised determinant of each mode, whose
  // leading one is forced so that a held mode still hands the divider a legal denominator
  assign div_start = det_info_r || (phase_r == PH_BEAT && count_r == CNT_W'(AT_DIV));
  assign div_den = phase_r == PH_BEAT ? den_norm_r :
      REC_W'(mantissa_out) | (REC_W'(1) << (REC_W - 1));

  tic_loop_recip #(
      .REC_W(REC_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_den  (div_den),
      .o_busy (div_busy),
      .o_done (div_done),
      .o_quo  (div_quo)
  );

  // rounded products, rounding add and then shift with saturation
  always_comb begin
    case (prod_op)
      OP_ARE, OP_AIM: round_half = half_a_r;
      OP_ZRE, OP_ZIM: round_half = half_z_r;
      OP_HRE, OP_HIM: round_half = RND_W'(1) <<< (H_SHIFT - 1);
      OP_HVRE, OP_HVIM: round_half = RND_W'(1) <<< (HV_SHIFT - 1);
      default: round_half = half_b_r;
    endcase
    case (tag_op_r[4])
      OP_ARE, OP_AIM: round_k = k_a_r;
      OP_ZRE, OP_ZIM: round_k = k_z_r;
      OP_HRE, OP_HIM: round_k = shift_t'(H_SHIFT);
      OP_HVRE, OP_HVIM: round_k = shift_t'(HV_SHIFT);
      default: round_k = k_b_r;
    endcase
  end

  assign rounded = shift_sat(rnd_r, round_k);

  always_ff @(posedge i_clk) begin
    if (prod_valid) begin
      rnd_r <= RND_W'(prod) + round_half;
    end

    if (tag_valid_r[4]) begin
      case (tag_op_r[4])
        OP_ARE, OP_AIM, OP_BRE, OP_BIM: begin
          ab_r[estimate_of(tag_op_r[4])] <= held_r[mode_r] ? '0 : rounded;
        end
        OP_ZRE:  z_r[RE] <= rounded;
        OP_ZIM:  z_r[IM] <= rounded;
        OP_HRE:  h_r[RE] <= rounded;
        OP_HIM:  h_r[IM] <= rounded;
        OP_HVRE: hv_r[RE] <= rounded;
        OP_HVIM: hv_r[IM] <= rounded;
        default: ;
      endcase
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum_rd |-> (phase_r == PH_BEAT ?
                   o_sum_sel == SUM_S0 || (o_sum_sel >= SUM_BPRE && o_sum_sel <= SUM_BTQ) :
                   o_sum_sel <= SUM_S2));

  a_beat_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_beat.valid |->
                   i_beat.mode >= EST_BEAT_MODE_W'(1) && i_beat.mode <= EST_BEAT_MODE_W'(MODES));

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |->
                   phase_r == PH_PROD || phase_r == PH_BEAT);

  a_quotient_at_z :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid && issue_op == OP_ZRE |->
                   !div_busy);

  a_quotient_at_ab :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_AB |-> !div_busy);

  // the cov pipeline has emptied before the mantissas are taken
  a_cov_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid && issue_op == OP_ZRE |->
                   !(cov_in_r || diff_r || neg_r || mag_r || or_r));
`endif

endmodule
