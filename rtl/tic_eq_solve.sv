module tic_eq_solve
  import tic_eq_pkg::*;
#(
    parameter  int NUM_CH    = 8,
    parameter  int EQ_SHAPES = 3,
    localparam int MODES     = NUM_CH / 2,
    localparam int MODE_W    = MODES > 1 ? $clog2(MODES) : 1,
    localparam int CH_W      = $clog2(NUM_CH),
    localparam int ORD_W     = 3
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_start,
    input  logic [    SWAP_W-1:0]                                 i_tag_swap,
    input  logic [    SWAP_W-1:0]                                 i_tag_track,
    output logic                                                  o_busy,
    output logic                                                  o_rd_en,
    output logic [    MODE_W-1:0]                                 o_rd_mode,
    output logic [  EQ_SEL_W-1:0]                                 o_rd_sel,
    input  logic [  EQ_SUM_W-1:0]                                 i_rd_data,
    input  logic [    NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] i_state,
    output logic                                                  o_shd_we,
    output logic [      CH_W-1:0]                                 o_shd_ch,
    output logic [     ORD_W-1:0]                                 o_shd_order,
    output logic [EQ_STATE_W-1:0]                                 o_shd_state,
    output logic                                                  o_commit,
    output logic [    SWAP_W-1:0]                                 o_commit_swap,
    output logic [    SWAP_W-1:0]                                 o_commit_track,
    input  logic [MAX_ORDERS-1:0]                                 i_order_en,
    input  logic [           4:0]                                 i_ridge,
    input  logic [MAX_ORDERS-1:0][           3:0]                 i_k_track,
    input  logic [MAX_ORDERS-1:0][           3:0]                 i_k_cold,
    input  logic [           3:0]                                 i_n_cold,
    input  logic [           4:0]                                 i_kl,
    input  logic [MAX_ORDERS-1:0][          15:0]                 i_conv_th,
    input  logic [           3:0]                                 i_conv_epochs,
    input  logic                                                  i_cold_restart,
    output logic                                                  o_converged,
    output logic [     MODES-1:0]                                 o_held,
    output logic [MAX_ORDERS-1:0]                                 o_clamp,
    output logic                                                  o_done
);

  localparam int ORDERS = EQ_SHAPES + 2;
  localparam int TRI = ORDERS * (ORDERS + 1) / 2;
  localparam int TRI_W = $clog2(TRI);
  localparam int TAG_W = 3 + TRI_W + 1 + CH_W;
  localparam int OI_W = $clog2(ORDERS);

  // arithmetic widths
  localparam int F = EQ_SOLVE_FRAC;
  localparam int W = EQ_SOLVE_W;
  localparam int REC = EQ_REC_W;
  localparam int EST_W = 32;
  localparam int E_W = 38;
  localparam int LEAD_W = 6;
  localparam int EXP_W = 8;
  localparam int TW_SCALE = 30;
  localparam int STATE_SHIFT = COEF_FRAC + EQ_STATE_FRAC;

  // shift ranges, outside which the result is the same as at the bound
  localparam int EST_T_MIN = -32;
  localparam int EST_T_MAX = 64;

  localparam int CNT_W = 7;
  localparam int TERM_W = 5;

  typedef logic signed [W-1:0] val_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_NORM,
    PH_REC,
    PH_LCOL,
    PH_VCOL,
    PH_FWD,
    PH_DIAG,
    PH_BACK,
    PH_EST,
    PH_DFT,
    PH_FINISH,
    PH_SKIP
  } phase_e;

  typedef enum logic [2:0] {
    DST_MAT,
    DST_LF,
    DST_VEC,
    DST_EST,
    DST_UPD
  } dst_e;

  typedef enum logic [2:0] {
    B_ONE,
    B_UNIT,
    B_LF,
    B_VEC,
    B_REC,
    B_TW
  } b_src_e;

  // twiddles, round(2^30 cos) and round(2^30 sin) of 2 pi i / 16
  localparam logic signed [31:0] TW_COS[16] = '{
      32'sd1073741824,
      32'sd992008094,
      32'sd759250125,
      32'sd410903207,
      32'sd0,
      -32'sd410903207,
      -32'sd759250125,
      -32'sd992008094,
      -32'sd1073741824,
      -32'sd992008094,
      -32'sd759250125,
      -32'sd410903207,
      32'sd0,
      32'sd410903207,
      32'sd759250125,
      32'sd992008094
  };

  localparam logic signed [31:0] TW_SIN[16] = '{
      32'sd0,
      32'sd410903207,
      32'sd759250125,
      32'sd992008094,
      32'sd1073741824,
      32'sd992008094,
      32'sd759250125,
      32'sd410903207,
      32'sd0,
      -32'sd410903207,
      -32'sd759250125,
      -32'sd992008094,
      -32'sd1073741824,
      -32'sd992008094,
      -32'sd759250125,
      -32'sd410903207
  };

  // lower triangle, row i and column j <= i
  function automatic logic [TRI_W-1:0] tri_index(input logic [ORD_W-1:0] i,
                                                 input logic [ORD_W-1:0] j);
    return TRI_W'((32'(i) * (32'(i) + 1)) >> 1) + TRI_W'(j);
  endfunction


  function automatic logic [LEAD_W-1:0] lead_one(input logic [EQ_SUM_W-1:0] value);
    logic [LEAD_W-1:0] pos;
    pos = '0;
    for (int i = 0; i < EQ_SUM_W; i++) begin
      if (value[i]) begin
        pos = LEAD_W'(i);
      end
    end
    return pos;
  endfunction

  function automatic exp_t clamp_exp(input exp_t value, input exp_t low, input exp_t high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // sequencer
  phase_e                                  phase_r;
  logic        [     CNT_W-1:0]            count_r;
  logic        [    MODE_W-1:0]            mode_r;
  logic        [     ORD_W-1:0]            col_r;
  logic        [     ORD_W-1:0]            row_r;
  logic                                    part_r;
  logic        [      CH_W-1:0]            ch_r;
  logic        [    TERM_W-1:0]            term_r;
  logic                                    issuing_r;
  logic        [    TERM_W-1:0]            terms;
  logic                                    term_last;
  logic                                    job_last;
  logic                                    pipe_busy;
  logic                                    last_mode;
  logic                                    held_all;
  logic                                    no_update;

  // settings of the run
  logic        [MAX_ORDERS-1:0]            order_en_r;
  logic        [           4:0]            ridge_r;
  logic        [    SWAP_W-1:0]            tag_swap_r;
  logic        [    SWAP_W-1:0]            tag_track_r;

  // normalised sums
  logic                                    norm_start;
  logic                                    norm_busy;
  logic                                    norm_done;
  logic                                    norm_held;
  logic                                    ld_wr_en;
  logic                                    ld_wr_vec;
  logic        [     ORD_W-1:0]            ld_wr_row;
  logic        [     ORD_W-1:0]            ld_wr_col;
  logic                                    ld_wr_im;
  val_t                                    ld_wr_value;
  logic        [    ORDERS-1:0][EXP_W-1:0] s_exp;
  exp_t                                    nu;
  logic                                    held_r;
  logic        [     MODES-1:0]            held_mask_r;
  logic        [     MODES-1:0]            held_out_r;

  // working registers of the mode
  val_t                                    mat_re_r     [   TRI];
  val_t                                    mat_im_r     [   TRI];
  val_t                                    lf_re_r      [   TRI];
  val_t                                    lf_im_r      [   TRI];
  val_t                                    vec_re_r     [ORDERS];
  val_t                                    vec_im_r     [ORDERS];
  logic        [       REC-1:0]            rec_r        [ORDERS];
  logic        [    LEAD_W-1:0]            rec_lead_r   [ORDERS];
  logic signed [     EST_W-1:0]            est_re_r     [ MODES] [ORDERS];
  logic signed [     EST_W-1:0]            est_im_r     [ MODES] [ORDERS];

  // pivot reciprocal
  val_t                                    pivot;
  logic        [    LEAD_W-1:0]            pivot_lead_r;
  logic                                    pivot_pos_r;
  logic        [       REC-1:0]            pivot_den;
  logic                                    div_start;
  logic                                    div_busy;
  logic                                    div_done;
  logic        [       REC-1:0]            div_quo;

  // issue
  logic                                    issue;
  val_t                                    op_a;
  val_t                                    op_b;
  b_src_e                                  b_src;
  logic                                    issue_sub;
  dst_e                                    issue_dst;
  logic        [     TRI_W-1:0]            issue_idx;
  logic                                    issue_part;
  exp_t                                    issue_shift;
  logic        [     ORD_W-1:0]            k_idx;
  logic        [           3:0]            tw_idx;
  logic        [    MODE_W-1:0]            dft_mode;
  logic signed [          32:0]            tw_val;

  // product pipeline
  logic        [     TAG_W-1:0]            issue_tag;
  logic        [     TAG_W-1:0]            out_tag;
  dst_e                                    out_dst;
  logic        [     TRI_W-1:0]            out_idx;
  logic                                    out_part;
  logic        [      CH_W-1:0]            out_ch;
  val_t                                    result;
  logic signed [     EST_W-1:0]            result_est;
  logic                                    write;

  // update
  logic                                    upd_start;
  logic                                    upd_finish;
  logic                                    upd_busy;
  logic                                    upd_commit;

  // sequencer
  assign last_mode = mode_r == MODE_W'(MODES - 1);
  assign held_all  = (held_mask_r | (MODES'(held_r) << mode_r)) == '1;
  assign no_update = held_all || order_en_r[ORDERS-1:0] == '0;

  always_comb begin
    case (phase_r)
      PH_VCOL: terms = TERM_W'(2 * col_r + 1);
      PH_FWD:  terms = TERM_W'(2 * col_r + 1);
      PH_BACK: terms = TERM_W'(2 * (ORDERS - 1 - 32'(col_r)) + 1);
      PH_DFT:  terms = TERM_W'(NUM_CH);
      default: terms = TERM_W'(1);
    endcase
  end

  assign term_last = term_r == terms - 1'b1;

  always_comb begin
    case (phase_r)
      PH_VCOL: job_last = row_r == ORD_W'(ORDERS - 1) && (part_r || row_r == col_r);
      PH_LCOL, PH_DIAG, PH_EST: job_last = row_r == ORD_W'(ORDERS - 1) && part_r;
      PH_FWD, PH_BACK: job_last = part_r;
      PH_DFT: job_last = row_r == ORD_W'(ORDERS - 1) && ch_r == CH_W'(NUM_CH - 1);
      default: job_last = 1'b1;
    endcase
  end

  assign issue = issuing_r && (phase_r == PH_LCOL || phase_r == PH_VCOL || phase_r == PH_FWD ||
      phase_r == PH_DIAG || phase_r == PH_BACK || phase_r == PH_EST || phase_r == PH_DFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_IDLE;
      count_r   <= '0;
      mode_r    <= '0;
      col_r     <= '0;
      row_r     <= '0;
      part_r    <= 1'b0;
      ch_r      <= '0;
      term_r    <= '0;
      issuing_r <= 1'b0;
    end else begin
      count_r <= count_r + 1'b1;

      // jobs, terms innermost
      if (issue) begin
        term_r <= term_r + 1'b1;
        if (term_last) begin
          term_r <= '0;
          if (phase_r == PH_DFT) begin
            ch_r <= ch_r + 1'b1;
            if (ch_r == CH_W'(NUM_CH - 1)) begin
              row_r <= row_r + 1'b1;
            end
          end else if (part_r || (phase_r == PH_VCOL && row_r == col_r)) begin
            part_r <= 1'b0;
            row_r  <= row_r + 1'b1;
          end else begin
            part_r <= 1'b1;
          end
          if (job_last) begin
            issuing_r <= 1'b0;
          end
        end
      end

      case (phase_r)
        PH_IDLE: begin
          mode_r <= '0;
          if (i_start) begin
            phase_r <= PH_NORM;
          end
        end
        PH_NORM: begin
          if (norm_done) begin
            phase_r <= PH_REC;
            count_r <= '0;
            col_r   <= '0;
          end
        end
        PH_REC: begin
          if (div_done) begin
            count_r <= '0;
            if (col_r == ORD_W'(ORDERS - 1)) begin
              phase_r   <= PH_FWD;
              col_r     <= ORD_W'(1);
              row_r     <= ORD_W'(1);
              part_r    <= 1'b0;
              issuing_r <= 1'b1;
            end else begin
              phase_r   <= PH_LCOL;
              row_r     <= col_r + 1'b1;
              part_r    <= 1'b0;
              issuing_r <= 1'b1;
            end
          end
        end
        PH_LCOL: begin
          if (!issuing_r && !pipe_busy) begin
            phase_r   <= PH_VCOL;
            col_r     <= col_r + 1'b1;
            row_r     <= col_r + 1'b1;
            part_r    <= 1'b0;
            issuing_r <= 1'b1;
          end
        end
        PH_VCOL: begin
          if (!issuing_r && !pipe_busy) begin
            phase_r <= PH_REC;
            count_r <= '0;
          end
        end
        PH_FWD: begin
          if (!issuing_r && !pipe_busy) begin
            issuing_r <= 1'b1;
            part_r    <= 1'b0;
            if (col_r == ORD_W'(ORDERS - 1)) begin
              phase_r <= PH_DIAG;
              row_r   <= '0;
            end else begin
              col_r <= col_r + 1'b1;
              row_r <= col_r + 1'b1;
            end
          end
        end
        PH_DIAG: begin
          if (!issuing_r && !pipe_busy) begin
            phase_r   <= PH_BACK;
            col_r     <= ORD_W'(ORDERS - 2);
            row_r     <= ORD_W'(ORDERS - 2);
            part_r    <= 1'b0;
            issuing_r <= 1'b1;
          end
        end
        PH_BACK: begin
          if (!issuing_r && !pipe_busy) begin
            issuing_r <= 1'b1;
            part_r    <= 1'b0;
            if (col_r == '0) begin
              phase_r <= PH_EST;
              row_r   <= '0;
            end else begin
              col_r <= col_r - 1'b1;
              row_r <= col_r - 1'b1;
            end
          end
        end
        PH_EST: begin
          if (!issuing_r && !pipe_busy) begin
            count_r <= '0;
            if (!last_mode) begin
              phase_r <= PH_NORM;
              mode_r  <= mode_r + 1'b1;
            end else if (no_update) begin
              phase_r <= PH_SKIP;
            end else begin
              phase_r   <= PH_DFT;
              row_r     <= '0;
              ch_r      <= '0;
              issuing_r <= 1'b1;
            end
          end
        end
        PH_DFT: begin
          if (!issuing_r && !pipe_busy) begin
            phase_r <= PH_FINISH;
          end
        end
        PH_FINISH: begin
          if (upd_commit) begin
            phase_r <= PH_IDLE;
          end
        end
        PH_SKIP: phase_r <= PH_IDLE;
        default: phase_r <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_IDLE && i_start) begin
      order_en_r  <= i_order_en;
      ridge_r     <= i_ridge;
      tag_swap_r  <= i_tag_swap;
      tag_track_r <= i_tag_track;
    end
  end

  // sums of the mode, normalised and ridged
  assign norm_start = (phase_r == PH_IDLE && i_start) ||
      (phase_r == PH_EST && !issuing_r && !pipe_busy && !last_mode);

  tic_eq_solve_norm #(
      .EQ_SHAPES(EQ_SHAPES),
      .EXP_W    (EXP_W)
  ) u_norm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (norm_start),
      .i_order_en(phase_r == PH_IDLE ? i_order_en : order_en_r),
      .i_ridge   (phase_r == PH_IDLE ? i_ridge : ridge_r),
      .o_rd_en   (o_rd_en),
      .o_rd_sel  (o_rd_sel),
      .i_rd_data (i_rd_data),
      .o_wr_en   (ld_wr_en),
      .o_wr_vec  (ld_wr_vec),
      .o_wr_row  (ld_wr_row),
      .o_wr_col  (ld_wr_col),
      .o_wr_im   (ld_wr_im),
      .o_wr_value(ld_wr_value),
      .o_s_exp   (s_exp),
      .o_nu      (nu),
      .o_held    (norm_held),
      .o_busy    (norm_busy),
      .o_done    (norm_done)
  );

  assign o_rd_mode = mode_r;

  // hold of the mode, from the diagonal and then from each pivot
  always_ff @(posedge i_clk) begin
    if (norm_done) begin
      held_r <= norm_held;
    end else if (phase_r == PH_REC && count_r == CNT_W'(1) && !pivot_pos_r) begin
      held_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_out_r <= '0;
    end else if (o_done) begin
      held_out_r <= held_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_IDLE) begin
      held_mask_r <= '0;
    end else if (phase_r == PH_EST && !issuing_r && !pipe_busy) begin
      held_mask_r[mode_r] <= held_r;
    end
  end

  // working registers, written by the load and by the product pipeline
  always_ff @(posedge i_clk) begin
    if (ld_wr_en && ld_wr_vec) begin
      if (ld_wr_im) vec_im_r[OI_W'(ld_wr_row)] <= ld_wr_value;
      else vec_re_r[OI_W'(ld_wr_row)] <= ld_wr_value;
    end else if (ld_wr_en) begin
      if (ld_wr_im) mat_im_r[tri_index(ld_wr_row, ld_wr_col)] <= ld_wr_value;
      else mat_re_r[tri_index(ld_wr_row, ld_wr_col)] <= ld_wr_value;
    end

    if (write) begin
      case (out_dst)
        DST_MAT: begin
          if (out_part) mat_im_r[out_idx] <= result;
          else mat_re_r[out_idx] <= result;
        end
        DST_LF: begin
          if (out_part) lf_im_r[out_idx] <= result;
          else lf_re_r[out_idx] <= result;
        end
        DST_VEC: begin
          if (out_part) vec_im_r[OI_W'(ORD_W'(out_idx))] <= result;
          else vec_re_r[OI_W'(ORD_W'(out_idx))] <= result;
        end
        DST_EST: begin
          if (out_part) est_im_r[mode_r][OI_W'(ORD_W'(out_idx))] <= held_r ? '0 : result_est;
          else est_re_r[mode_r][OI_W'(ORD_W'(out_idx))] <= held_r ? '0 : result_est;
        end
        default: ;
      endcase
    end
  end

  // reciprocal of the pivot, normalised to [2^(REC-1), 2^REC)
  assign pivot = mat_re_r[tri_index(col_r, col_r)];

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_REC && count_r == '0) begin
      pivot_lead_r <= pivot[W-1] ? '0 : lead_one(EQ_SUM_W'(pivot));
      pivot_pos_r  <= !pivot[W-1] && pivot != '0;
    end
  end

  always_comb begin
    logic [W+REC-1:0] wide;
    wide      = (W + REC)'(pivot) << (REC - 1);
    pivot_den = REC'(wide >> pivot_lead_r);
    if (!pivot_pos_r) begin
      pivot_den = REC'(1) << (REC - 1);
    end
  end

  assign div_start = phase_r == PH_REC && count_r == CNT_W'(1);

  tic_loop_recip #(
      .REC_W(REC)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start),
      .i_den  (pivot_den),
      .o_busy (div_busy),
      .o_done (div_done),
      .o_quo  (div_quo)
  );

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_REC && div_done) begin
      rec_r[OI_W'(col_r)]      <= div_quo;
      rec_lead_r[OI_W'(col_r)] <= pivot_lead_r;
    end
  end

  // operands of the issued product
  assign k_idx    = ORD_W'(term_r - 1'b1) >> 1;
  assign dft_mode = MODE_W'(term_r >> 1);

  always_comb begin
    logic [CH_W-1:0] phase_step;
    phase_step = CH_W'((32'(dft_mode) + 1) * 32'(ch_r));
    tw_idx     = 4'(phase_step) << (4 - CH_W);
    tw_val     = term_r[0] ? 33'(TW_SIN[tw_idx]) : 33'(TW_COS[tw_idx]);
    if (32'(dft_mode) < MODES - 1) begin
      tw_val = tw_val <<< 1;
    end
  end

  always_comb begin
    logic [ORD_W-1:0] back_k;
    logic             half;
    back_k      = col_r + 1'b1 + k_idx;
    half        = !term_r[0];
    op_a        = '0;
    b_src       = B_UNIT;
    op_b        = '0;
    issue_sub   = 1'b0;
    issue_dst   = DST_VEC;
    issue_idx   = TRI_W'(row_r);
    issue_part  = part_r;
    issue_shift = exp_t'(F);
    case (phase_r)
      PH_VCOL: begin
        issue_dst = DST_MAT;
        issue_idx = tri_index(row_r, col_r);
        if (term_r == '0) begin
          op_a = part_r ? mat_im_r[tri_index(row_r, col_r)] : mat_re_r[tri_index(row_r, col_r)];
        end else begin
          b_src     = B_LF;
          issue_sub = 1'b1;
          case ({
            part_r, half
          })
            2'b00: begin
              op_a = mat_re_r[tri_index(row_r, k_idx)];
              op_b = lf_re_r[tri_index(col_r, k_idx)];
            end
            2'b01: begin
              op_a = mat_im_r[tri_index(row_r, k_idx)];
              op_b = lf_im_r[tri_index(col_r, k_idx)];
            end
            2'b10: begin
              op_a = mat_im_r[tri_index(row_r, k_idx)];
              op_b = lf_re_r[tri_index(col_r, k_idx)];
            end
            default: begin
              op_a      = mat_re_r[tri_index(row_r, k_idx)];
              op_b      = lf_im_r[tri_index(col_r, k_idx)];
              issue_sub = 1'b0;
            end
          endcase
        end
      end
      PH_LCOL: begin
        op_a = part_r ? mat_im_r[tri_index(row_r, col_r)] : mat_re_r[tri_index(row_r, col_r)];
        b_src = B_REC;
        issue_dst = DST_LF;
        issue_idx = tri_index(row_r, col_r);
        issue_shift = exp_t'(REC - F) + exp_t'(rec_lead_r[OI_W'(col_r)]);
      end
      PH_FWD: begin
        if (term_r == '0) begin
          op_a = part_r ? vec_im_r[OI_W'(col_r)] : vec_re_r[OI_W'(col_r)];
        end else begin
          b_src     = B_VEC;
          issue_sub = 1'b1;
          case ({
            part_r, half
          })
            2'b00: begin
              op_a = lf_re_r[tri_index(col_r, k_idx)];
              op_b = vec_re_r[OI_W'(k_idx)];
            end
            2'b01: begin
              op_a      = lf_im_r[tri_index(col_r, k_idx)];
              op_b      = vec_im_r[OI_W'(k_idx)];
              issue_sub = 1'b0;
            end
            2'b10: begin
              op_a = lf_re_r[tri_index(col_r, k_idx)];
              op_b = vec_im_r[OI_W'(k_idx)];
            end
            default: begin
              op_a = lf_im_r[tri_index(col_r, k_idx)];
              op_b = vec_re_r[OI_W'(k_idx)];
            end
          endcase
        end
      end
      PH_DIAG: begin
        op_a        = part_r ? vec_im_r[OI_W'(row_r)] : vec_re_r[OI_W'(row_r)];
        b_src       = B_REC;
        issue_shift = exp_t'(REC - F) + exp_t'(rec_lead_r[OI_W'(row_r)]);
      end
      PH_BACK: begin
        if (term_r == '0) begin
          op_a = part_r ? vec_im_r[OI_W'(col_r)] : vec_re_r[OI_W'(col_r)];
        end else begin
          b_src     = B_VEC;
          issue_sub = 1'b1;
          case ({
            part_r, half
          })
            2'b00: begin
              op_a = lf_re_r[tri_index(back_k, col_r)];
              op_b = vec_re_r[OI_W'(back_k)];
            end
            2'b01: begin
              op_a = lf_im_r[tri_index(back_k, col_r)];
              op_b = vec_im_r[OI_W'(back_k)];
            end
            2'b10: begin
              op_a = lf_re_r[tri_index(back_k, col_r)];
              op_b = vec_im_r[OI_W'(back_k)];
            end
            default: begin
              op_a      = lf_im_r[tri_index(back_k, col_r)];
              op_b      = vec_re_r[OI_W'(back_k)];
              issue_sub = 1'b0;
            end
          endcase
        end
      end
      PH_EST: begin
        op_a = part_r ? vec_im_r[OI_W'(row_r)] : vec_re_r[OI_W'(row_r)];
        b_src = B_ONE;
        issue_dst = DST_EST;
        issue_shift = clamp_exp(
          exp_t'(F - STATE_SHIFT) - nu + $signed(
              s_exp[OI_W'(row_r)]
          ),
          exp_t'(EST_T_MIN),
          exp_t'(EST_T_MAX)
        );
      end
      PH_DFT: begin
        op_a = val_t'(est_re_r[dft_mode][OI_W'(row_r)]);
        if (term_r[0]) begin
          op_a = val_t'(est_im_r[dft_mode][OI_W'(row_r)]);
        end
        b_src = B_TW;
        issue_sub = term_r[0];
        issue_dst = DST_UPD;
        issue_shift = exp_t'(TW_SCALE);
      end
      default: ;
    endcase

    case (b_src)
      B_ONE:   op_b = val_t'(1);
      B_UNIT:  op_b = val_t'(1) <<< F;
      B_REC:   op_b = val_t'({1'b0, rec_r[OI_W'(phase_r == PH_LCOL ? col_r : row_r)]});
      B_TW:    op_b = val_t'(tw_val);
      default: ;
    endcase
  end

  // products, their sum and its rounding
  assign issue_tag = {issue_dst, issue_idx, issue_part, ch_r};

  tic_eq_solve_mac #(
      .TAG_W (TAG_W),
      .EXP_W (EXP_W),
      .OUT2_W(EST_W)
  ) u_mac (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_issue  (issue),
      .i_first  (term_r == '0),
      .i_last   (term_last),
      .i_sub    (issue_sub),
      .i_a      (op_a),
      .i_b      (op_b),
      .i_shift  (issue_shift),
      .i_tag    (issue_tag),
      .o_busy   (pipe_busy),
      .o_valid  (write),
      .o_tag    (out_tag),
      .o_result (result),
      .o_result2(result_est)
  );

  assign {out_dst, out_idx, out_part, out_ch} = out_tag;

  // step, leakage, clamps, mean removal and shadow writes
  assign upd_start = phase_r == PH_IDLE && i_start;
  assign upd_finish = phase_r == PH_DFT && !issuing_r && !pipe_busy;

  tic_eq_solve_update #(
      .NUM_CH   (NUM_CH),
      .EQ_SHAPES(EQ_SHAPES),
      .EST_W    (E_W)
  ) u_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (upd_start),
      .i_order_en    (i_order_en),
      .i_k_track     (i_k_track),
      .i_k_cold      (i_k_cold),
      .i_n_cold      (i_n_cold),
      .i_kl          (i_kl),
      .i_conv_th     (i_conv_th),
      .i_conv_epochs (i_conv_epochs),
      .i_cold_restart(i_cold_restart),
      .i_state       (i_state),
      .i_est_valid   (write && out_dst == DST_UPD),
      .i_est_ch      (out_ch),
      .i_est_order   (ORD_W'(out_idx)),
      .i_est         (result[E_W-1:0]),
      .i_finish      (upd_finish),
      .o_busy        (upd_busy),
      .o_shd_we      (o_shd_we),
      .o_shd_ch      (o_shd_ch),
      .o_shd_order   (o_shd_order),
      .o_shd_state   (o_shd_state),
      .o_commit      (upd_commit),
      .o_clamp       (o_clamp),
      .o_converged   (o_converged)
  );

  assign o_busy         = phase_r != PH_IDLE;
  assign o_commit       = upd_commit;
  assign o_commit_swap  = tag_swap_r;
  assign o_commit_track = tag_track_r;
  assign o_held         = held_out_r;
  assign o_done         = upd_commit || phase_r == PH_SKIP;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_start_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> o_busy);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_done_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_busy);

  a_read_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> o_busy);

  a_norm_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_busy |-> phase_r == PH_NORM);

  a_commit_in_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_commit |-> phase_r == PH_FINISH);

  a_update_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_start |-> !upd_busy);

  a_divider_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);

  a_issue_after_divider :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !div_busy);

  a_job_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> 32'(row_r) < ORDERS);

  a_write_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write && out_dst != DST_UPD |->
      phase_r != PH_DFT);
`endif

endmodule
