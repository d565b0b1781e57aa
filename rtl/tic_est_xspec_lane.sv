module tic_est_xspec_lane
  import tic_pkg::*;
#(
    parameter int BIN_W = 32,
    parameter int WEIGHT_W = 16,
    parameter int NU_W = 9,
    parameter int Q_W = 30
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic                         i_valid,
    input  logic                         i_conj,
    input  logic          [   BIN_W-1:0] i_bin_f,
    input  logic          [   BIN_W-1:0] i_bin_g,
    input  logic          [WEIGHT_W-1:0] i_weight,
    input  logic signed   [    NU_W-1:0] i_nu,
    input  logic          [     Q_W-1:0] i_q,
    output est_blk_sums_t                o_sum
);

  localparam int COMP_W = BIN_W / 2;
  localparam int PROD_W = 2 * COMP_W;
  localparam int HALF_W = 16;
  localparam int NU_SQ_W = 2 * NU_W - 2;
  localparam int NU_PROD_W = NU_W + HALF_W;

  typedef logic signed [COMP_W-1:0] comp_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [NU_PROD_W-1:0] nu_prod_t;

  typedef logic [HALF_W-1:0] half_t;

  // weight times the low half (unsigned) or the high half (signed) of a 32-bit value
  function automatic prod_t weight_lo(input logic [WEIGHT_W-1:0] weight, input half_t value);
    return prod_t'({1'b0, weight} * {1'b0, value});
  endfunction

  function automatic prod_t weight_hi(input logic [WEIGHT_W-1:0] weight, input half_t value);
    return prod_t'($signed({1'b0, weight}) * $signed(value));
  endfunction

  function automatic half_t carry_of(input prod_t product);
    return half_t'(product >> HALF_W);
  endfunction

  function automatic nu_prod_t nu_lo(input logic signed [NU_W-1:0] nu, input half_t value);
    return nu_prod_t'(nu * $signed({1'b0, value}));
  endfunction

  function automatic nu_prod_t nu_hi(input logic signed [NU_W-1:0] nu, input half_t value);
    return nu_prod_t'(nu * $signed(value));
  endfunction

  // valid, one bit per stage
  localparam int STAGES = 6;

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // bin products
  comp_t f_re;
  comp_t f_im;
  comp_t g_re;
  comp_t g_im;

  assign f_re = i_bin_f[COMP_W-1:0];
  assign f_im = i_bin_f[BIN_W-1:COMP_W];
  assign g_re = i_bin_g[COMP_W-1:0];
  assign g_im = i_bin_g[BIN_W-1:COMP_W];

  prod_t                      re_re_r;
  prod_t                      im_im_r;
  prod_t                      im_re_r;
  prod_t                      re_im_r;
  logic                       conj_r;
  logic        [WEIGHT_W-1:0] weight_r[2];
  logic signed [    NU_W-1:0] nu_r    [4];
  // a valid pair never has nu = -256 (bin 256 is masked), so nu^2 fits 16 bits unsigned
  logic        [ NU_SQ_W-1:0] nu_sq_r [4];

  always_ff @(posedge i_clk) begin
    re_re_r     <= g_re * f_re;
    im_im_r     <= g_im * f_im;
    im_re_r     <= g_im * f_re;
    re_im_r     <= g_re * f_im;
    conj_r      <= i_conj;
    weight_r[0] <= i_weight;
    weight_r[1] <= weight_r[0];
    nu_r[0]     <= i_nu;
    nu_sq_r[0]  <= NU_SQ_W'(i_nu * i_nu);
    for (int s = 1; s < 4; s++) begin
      nu_r[s] <= nu_r[s-1];
    end
    for (int s = 1; s < 4; s++) begin
      nu_sq_r[s] <= nu_sq_r[s-1];
    end
  end

  // cross spectrum, conjugated when both bins were read as conjugates
  prod_t cross_re_r;
  prod_t cross_im_r;

  always_ff @(posedge i_clk) begin
    cross_re_r <= re_re_r + im_im_r;
    cross_im_r <= conj_r ? re_im_r - im_re_r : im_re_r - re_im_r;
  end

  // weight products split at bit 16, only the carry of the low product is kept
  half_t           u_re_lo_r;
  prod_t           u_re_hi_r;
  half_t           u_im_lo_r;
  prod_t           u_im_hi_r;
  half_t           w_lo_r;
  logic  [Q_W-1:0] w_hi_r;

  always_ff @(posedge i_clk) begin
    u_re_lo_r <= carry_of(weight_lo(weight_r[1], cross_re_r[HALF_W-1:0]));
    u_re_hi_r <= weight_hi(weight_r[1], cross_re_r[PROD_W-1:HALF_W]);
    u_im_lo_r <= carry_of(weight_lo(weight_r[1], cross_im_r[HALF_W-1:0]));
    u_im_hi_r <= weight_hi(weight_r[1], cross_im_r[PROD_W-1:HALF_W]);
    w_lo_r    <= carry_of(weight_lo(weight_r[1], i_q[HALF_W-1:0]));
    w_hi_r    <= Q_W'(weight_r[1] * i_q[Q_W-1:HALF_W]);
  end

  // ure, uim and w
  prod_t u_re_r;
  prod_t u_im_r;
  prod_t w_r;

  always_ff @(posedge i_clk) begin
    u_re_r <= u_re_hi_r + PROD_W'(u_re_lo_r);
    u_im_r <= u_im_hi_r + PROD_W'(u_im_lo_r);
    w_r    <= PROD_W'(w_hi_r) + PROD_W'(w_lo_r);
  end

  // bin-weighted products, split at bit 16
  nu_prod_t              v_re_lo_r;
  nu_prod_t              v_re_hi_r;
  nu_prod_t              v_im_lo_r;
  nu_prod_t              v_im_hi_r;
  nu_prod_t              s1_lo_r;
  nu_prod_t              s1_hi_r;
  logic     [PROD_W-1:0] s2_lo_r;
  logic     [PROD_W-1:0] s2_hi_r;
  prod_t                 u_re_d_r;
  prod_t                 u_im_d_r;
  prod_t                 w_d_r;

  always_ff @(posedge i_clk) begin
    v_re_lo_r <= nu_lo(nu_r[3], u_re_r[HALF_W-1:0]);
    v_re_hi_r <= nu_hi(nu_r[3], u_re_r[PROD_W-1:HALF_W]);
    v_im_lo_r <= nu_lo(nu_r[3], u_im_r[HALF_W-1:0]);
    v_im_hi_r <= nu_hi(nu_r[3], u_im_r[PROD_W-1:HALF_W]);
    s1_lo_r   <= nu_lo(nu_r[3], w_r[HALF_W-1:0]);
    s1_hi_r   <= nu_hi(nu_r[3], w_r[PROD_W-1:HALF_W]);
    s2_lo_r   <= nu_sq_r[3] * w_r[HALF_W-1:0];
    s2_hi_r   <= nu_sq_r[3] * w_r[PROD_W-1:HALF_W];
    u_re_d_r  <= u_re_r;
    u_im_d_r  <= u_im_r;
    w_d_r     <= w_r;
  end

  // terms of the block sums
  est_blk_sums_t term_r;

  always_ff @(posedge i_clk) begin
    term_r.u_re <= EST_U_W'(u_re_d_r);
    term_r.u_im <= EST_U_W'(u_im_d_r);
    term_r.s0   <= EST_U_W'(w_d_r);
    term_r.v_re <= (EST_V_W'(v_re_hi_r) <<< HALF_W) + EST_V_W'(v_re_lo_r);
    term_r.v_im <= (EST_V_W'(v_im_hi_r) <<< HALF_W) + EST_V_W'(v_im_lo_r);
    term_r.s1   <= (EST_V_W'(s1_hi_r) <<< HALF_W) + EST_V_W'(s1_lo_r);
    term_r.s2   <= (EST_S2_W'(s2_hi_r) << HALF_W) + EST_S2_W'(s2_lo_r);
  end

  // block sums of the lane's mode
  est_blk_sums_t sum_nxt;

  always_comb begin
    sum_nxt.u_re = o_sum.u_re + term_r.u_re;
    sum_nxt.u_im = o_sum.u_im + term_r.u_im;
    sum_nxt.v_re = o_sum.v_re + term_r.v_re;
    sum_nxt.v_im = o_sum.v_im + term_r.v_im;
    sum_nxt.s0   = o_sum.s0 + term_r.s0;
    sum_nxt.s1   = o_sum.s1 + term_r.s1;
    sum_nxt.s2   = o_sum.s2 + term_r.s2;
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      o_sum <= '0;
    end else if (valid_r[STAGES-1]) begin
      o_sum <= sum_nxt;
    end
  end

`ifndef SYNTHESIS
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !(|valid_r));

  a_nu_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_nu != {1'b1, {(NU_W - 1) {1'b0}}});

  a_weighted_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> (w_r[PROD_W-1:PROD_W-2] == 2'b00)
                   && (u_re_r[PROD_W-1] == u_re_r[PROD_W-2])
                   && (u_im_r[PROD_W-1] == u_im_r[PROD_W-2]));

  // the split products must recombine to the whole bin-weighted terms, because
  // an error in them cancels over a full pass and never reaches the block sums
  logic signed [NU_W-1:0] nu_chk_r[2];

  always_ff @(posedge i_clk) begin
    nu_chk_r[0] <= nu_r[3];
    nu_chk_r[1] <= nu_chk_r[0];
  end

  a_split_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-1] |-> (term_r.v_re == EST_V_W'(nu_chk_r[1] * term_r.u_re))
                          && (term_r.v_im == EST_V_W'(nu_chk_r[1] * term_r.u_im))
                          && (term_r.s1 == EST_V_W'(nu_chk_r[1] * term_r.s0))
                          && (term_r.s2 == EST_S2_W'(nu_chk_r[1] * nu_chk_r[1] * term_r.s0)));
`endif

endmodule
