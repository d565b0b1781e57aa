module tic_est_fft_bfly
  import tic_pkg::*;
  import tic_est_tables_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_split,
    input  logic                          i_lo_conj,
    input  logic                          i_hi_conj,
    input  logic      [              1:0] i_sg,
    input  logic      [EST_BIN_IDX_W-1:0] i_tw,
    input  logic      [        TAG_W-1:0] i_tag,
    input  est_cplx_t                     i_a,
    input  est_cplx_t                     i_b,
    output logic                          o_valid,
    output logic                          o_split,
    output logic      [        TAG_W-1:0] o_tag,
    output est_cplx_t                     o_lo,
    output est_cplx_t                     o_hi,
    output logic                          o_above13,
    output logic                          o_above14
);

  localparam int SUM_W = EST_Y_W + 1;
  localparam int PROD_W = SUM_W + EST_TW_W;
  localparam int OUT_ACC_W = PROD_W + 2;
  localparam int STAGE_SHIFT = 15;
  localparam int SPLIT_SHIFT = 16;
  localparam int STAGE_BOUND = 23172;
  localparam int SPLIT_BOUND = 19778;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [EST_TW_W-1:0] tw_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [OUT_ACC_W-1:0] acc_t;
  typedef logic signed [EST_Y_W-1:0] y_t;

  // operands
  logic                          valid1_r;
  logic                          split1_r;
  logic                          lo_conj1_r;
  logic                          hi_conj1_r;
  logic      [              1:0] sg1_r;
  logic      [EST_BIN_IDX_W-1:0] tw1_r;
  logic      [        TAG_W-1:0] tag1_r;
  est_cplx_t                     a1_r;
  est_cplx_t                     b1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    split1_r   <= i_split;
    lo_conj1_r <= i_lo_conj;
    hi_conj1_r <= i_hi_conj;
    sg1_r      <= i_sg;
    tw1_r      <= i_tw;
    tag1_r     <= i_tag;
    a1_r       <= i_a;
    b1_r       <= i_b;
  end

  // sum, difference and twiddle; the split stage takes the conjugate of b
  logic             valid2_r;
  logic             split2_r;
  logic             lo_conj2_r;
  logic             hi_conj2_r;
  logic [      1:0] sg2_r;
  logic [TAG_W-1:0] tag2_r;
  sum_t             u_re2_r;
  sum_t             u_im2_r;
  sum_t             d_re2_r;
  sum_t             d_im2_r;
  tw_t              w_re2_r;
  tw_t              w_im2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    split2_r   <= split1_r;
    lo_conj2_r <= lo_conj1_r;
    hi_conj2_r <= hi_conj1_r;
    sg2_r    <= sg1_r;
    tag2_r   <= tag1_r;
    u_re2_r  <= sum_t'(a1_r.re) + sum_t'(b1_r.re);
    d_re2_r  <= sum_t'(a1_r.re) - sum_t'(b1_r.re);
    if (split1_r) begin
      u_im2_r <= sum_t'(a1_r.im) - sum_t'(b1_r.im);
      d_im2_r <= sum_t'(a1_r.im) + sum_t'(b1_r.im);
    end else begin
      u_im2_r <= sum_t'(a1_r.im) + sum_t'(b1_r.im);
      d_im2_r <= sum_t'(a1_r.im) - sum_t'(b1_r.im);
    end
    w_re2_r <= EST_WRE[tw1_r];
    w_im2_r <= EST_WIM[tw1_r];
  end

  // products and the rounded sum terms
  logic              valid3_r;
  logic              split3_r;
  logic              lo_conj3_r;
  logic              hi_conj3_r;
  logic  [      1:0] sg3_r;
  logic  [TAG_W-1:0] tag3_r;
  prod_t             p_rr3_r;
  prod_t             p_ii3_r;
  prod_t             p_ri3_r;
  prod_t             p_ir3_r;
  acc_t              x_lo_re3_r;
  acc_t              x_lo_im3_r;
  acc_t              x_hi_re3_r;
  acc_t              x_hi_im3_r;
  acc_t              x_lo_re;
  acc_t              x_lo_im;
  acc_t              x_hi_re;
  acc_t              x_hi_im;
  sum_t              round_re;
  sum_t              round_im;
  sum_t              round_conj;

  // each term carries the rounding constant of its output, 2^(k-1) for a shift by k;
  // a conjugated split output is rounded as -floor(y) = floor(-y + 2^k - 1)
  always_comb begin
    round_re   = u_re2_r + (sum_t'(1) <<< sg2_r);
    round_im   = u_im2_r + (sum_t'(1) <<< sg2_r);
    round_conj = (sum_t'(1) <<< sg2_r) - sum_t'(1) - u_im2_r;
    if (split2_r) begin
      x_lo_re = acc_t'(round_re) <<< STAGE_SHIFT;
      x_hi_re = x_lo_re;
      x_lo_im = acc_t'(round_im) <<< STAGE_SHIFT;
      x_hi_im = x_lo_im;
      if (lo_conj2_r) begin
        x_lo_im = (acc_t'(round_conj) <<< STAGE_SHIFT) + acc_t'((1 << STAGE_SHIFT) - 1);
      end
      if (hi_conj2_r) begin
        x_hi_im = (acc_t'(round_conj) <<< STAGE_SHIFT) + acc_t'((1 << STAGE_SHIFT) - 1);
      end
    end else begin
      x_hi_re = acc_t'(1) <<< (STAGE_SHIFT - 1 + int'(sg2_r));
      x_hi_im = x_hi_re;
      x_lo_re = (acc_t'(u_re2_r) <<< STAGE_SHIFT) + x_hi_re;
      x_lo_im = (acc_t'(u_im2_r) <<< STAGE_SHIFT) + x_hi_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    split3_r   <= split2_r;
    lo_conj3_r <= lo_conj2_r;
    hi_conj3_r <= hi_conj2_r;
    sg3_r      <= sg2_r;
    tag3_r     <= tag2_r;
    p_rr3_r    <= d_re2_r * w_re2_r;
    p_ii3_r    <= d_im2_r * w_im2_r;
    p_ri3_r    <= d_re2_r * w_im2_r;
    p_ir3_r    <= d_im2_r * w_re2_r;
    x_lo_re3_r <= x_lo_re;
    x_lo_im3_r <= x_lo_im;
    x_hi_re3_r <= x_hi_re;
    x_hi_im3_r <= x_hi_im;
  end

  // complex product
  logic             valid4_r;
  logic             split4_r;
  logic             lo_conj4_r;
  logic             hi_conj4_r;
  logic [      1:0] sg4_r;
  logic [TAG_W-1:0] tag4_r;
  acc_t             p_re4_r;
  acc_t             p_im4_r;
  acc_t             x_lo_re4_r;
  acc_t             x_lo_im4_r;
  acc_t             x_hi_re4_r;
  acc_t             x_hi_im4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r <= 1'b0;
    end else begin
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    split4_r   <= split3_r;
    lo_conj4_r <= lo_conj3_r;
    hi_conj4_r <= hi_conj3_r;
    sg4_r      <= sg3_r;
    tag4_r     <= tag3_r;
    p_re4_r    <= acc_t'(p_rr3_r) - acc_t'(p_ii3_r);
    p_im4_r    <= acc_t'(p_ri3_r) + acc_t'(p_ir3_r);
    x_lo_re4_r <= x_lo_re3_r;
    x_lo_im4_r <= x_lo_im3_r;
    x_hi_re4_r <= x_hi_re3_r;
    x_hi_im4_r <= x_hi_im3_r;
  end

  // output sums, shift and range
  acc_t lo_re_sum;
  acc_t lo_im_sum;
  acc_t hi_re_sum;
  acc_t hi_im_sum;
  acc_t lo_re_full;
  acc_t lo_im_full;
  acc_t hi_re_full;
  acc_t hi_im_full;
  int   shift;

  always_comb begin
    // lo is Y[q] and hi conj(Y[256 - q]), a conjugated lo is Y[256 - q] and a conjugated
    // hi conj(Y[q])
    if (split4_r) begin
      lo_re_sum = lo_conj4_r ? x_lo_re4_r - p_im4_r : x_lo_re4_r + p_im4_r;
      lo_im_sum = x_lo_im4_r - p_re4_r;
      hi_re_sum = hi_conj4_r ? x_hi_re4_r + p_im4_r : x_hi_re4_r - p_im4_r;
      hi_im_sum = x_hi_im4_r + p_re4_r;
      shift     = SPLIT_SHIFT + int'(sg4_r);
    end else begin
      lo_re_sum = x_lo_re4_r;
      lo_im_sum = x_lo_im4_r;
      hi_re_sum = x_hi_re4_r + p_re4_r;
      hi_im_sum = x_hi_im4_r + p_im4_r;
      shift     = STAGE_SHIFT + int'(sg4_r);
    end
    lo_re_full = lo_re_sum >>> shift;
    lo_im_full = lo_im_sum >>> shift;
    hi_re_full = hi_re_sum >>> shift;
    hi_im_full = hi_im_sum >>> shift;
  end

  function automatic logic outside(input acc_t value, input int bits);
    return (value < -(acc_t'(1) <<< bits)) || (value >= (acc_t'(1) <<< bits));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_split <= split4_r;
    o_tag <= tag4_r;
    o_lo.re <= y_t'(lo_re_full);
    o_lo.im <= y_t'(lo_im_full);
    o_hi.re <= y_t'(hi_re_full);
    o_hi.im <= y_t'(hi_im_full);
    o_above13 <= outside(
        lo_re_full, 13
    ) || outside(
        lo_im_full, 13
    ) || outside(
        hi_re_full, 13
    ) || outside(
        hi_im_full, 13
    );
    o_above14 <= outside(
        lo_re_full, 14
    ) || outside(
        lo_im_full, 14
    ) || outside(
        hi_re_full, 14
    ) || outside(
        hi_im_full, 14
    );
  end

`ifndef SYNTHESIS
  logic [OUT_ACC_W-1:0] bound;
  logic                 in_bound;

  always_comb begin
    bound = split4_r ? OUT_ACC_W'(SPLIT_BOUND) : OUT_ACC_W'(STAGE_BOUND);
    in_bound = 1'b1;
    for (int c = 0; c < 4; c++) begin
      acc_t value;
      case (c)
        0: value = lo_re_full;
        1: value = lo_im_full;
        2: value = hi_re_full;
        default: value = hi_im_full;
      endcase
      in_bound &= (value >= -$signed(bound)) && (value <= $signed(bound));
    end
  end

  a_output_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid4_r |-> in_bound);
`endif

endmodule
