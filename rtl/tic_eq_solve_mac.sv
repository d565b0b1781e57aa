module tic_eq_solve_mac
  import tic_eq_pkg::*;
#(
    parameter  int TAG_W  = 8,
    parameter  int EXP_W  = 8,
    parameter  int OUT2_W = 32,
    localparam int W      = EQ_SOLVE_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_issue,
    input  logic                     i_first,
    input  logic                     i_last,
    input  logic                     i_sub,
    input  logic signed [     W-1:0] i_a,
    input  logic signed [     W-1:0] i_b,
    input  logic signed [ EXP_W-1:0] i_shift,
    input  logic        [ TAG_W-1:0] i_tag,
    output logic                     o_busy,
    output logic                     o_valid,
    output logic        [ TAG_W-1:0] o_tag,
    output logic signed [     W-1:0] o_result,
    output logic signed [OUT2_W-1:0] o_result2
);

  localparam int PROD_W = 2 * W;
  localparam int ACC_W = PROD_W + 4;
  localparam int PRE_W = W + 2;
  localparam int PIPE = 6;
  localparam int PROD_STAGE = 3;
  localparam int SUM_STAGE = 4;

  // shifts outside this range give the same result as the bound
  localparam int T_MIN = -32;
  localparam int T_MAX = 64;
  localparam int WIDE_W = ACC_W + 1 - T_MIN;

  typedef logic signed [EXP_W-1:0] exp_t;

  logic signed [PROD_W-1:0] prod;
  logic        [  PIPE-1:0] valid_r;
  logic        [  PIPE-1:0] first_r;
  logic        [  PIPE-1:0] last_r;
  logic        [  PIPE-1:0] sub_r;
  logic        [ TAG_W-1:0] tag_r   [PIPE];
  exp_t                     shift_r [PIPE];
  logic signed [ ACC_W-1:0] acc_r;
  logic signed [WIDE_W-1:0] wide;
  logic signed [WIDE_W-1:0] shifted;
  logic signed [ PRE_W-1:0] pre_r;
  logic signed [   PRE_W:0] rounded;

  // multiplier, the product appears four cycles after its issue
  tic_eq_solve_mul #(
      .OP_W(W)
  ) u_mul (
      .i_clk (i_clk),
      .i_a   (i_a),
      .i_b   (i_b),
      .o_prod(prod)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PIPE-2:0], i_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r    <= {first_r[PIPE-2:0], i_first};
    last_r     <= {last_r[PIPE-2:0], i_last};
    sub_r      <= {sub_r[PIPE-2:0], i_sub};
    tag_r[0]   <= i_tag;
    shift_r[0] <= i_shift;
    for (int s = 1; s < PIPE; s++) begin
      tag_r[s]   <= tag_r[s-1];
      shift_r[s] <= shift_r[s-1];
    end
  end

  // sum of the job's products
  always_ff @(posedge i_clk) begin
    if (valid_r[PROD_STAGE]) begin
      if (first_r[PROD_STAGE]) begin
        acc_r <= sub_r[PROD_STAGE] ? -ACC_W'(prod) : ACC_W'(prod);
      end else begin
        acc_r <= sub_r[PROD_STAGE] ? acc_r - ACC_W'(prod) : acc_r + ACC_W'(prod);
      end
    end
  end

  // sh(sum, t - 1) saturated to PRE_W, then (+1) >>> 1 saturated to each result width
  assign wide    = WIDE_W'(acc_r) <<< (1 - T_MIN);
  assign shifted = wide >>> (shift_r[SUM_STAGE] - exp_t'(T_MIN));

  always_ff @(posedge i_clk) begin
    pre_r <= shifted[PRE_W-1:0];
    if (shifted[WIDE_W-1:PRE_W-1] != '0 && shifted[WIDE_W-1:PRE_W-1] != '1) begin
      pre_r <= shifted[WIDE_W-1] ? {1'b1, {(PRE_W - 1) {1'b0}}} : {1'b0, {(PRE_W - 1) {1'b1}}};
    end
  end

  always_comb begin
    rounded   = (PRE_W + 1)'((pre_r + PRE_W'(1)) >>> 1);
    o_result  = rounded[W-1:0];
    o_result2 = rounded[OUT2_W-1:0];
    if (rounded[PRE_W:W-1] != '0 && rounded[PRE_W:W-1] != '1) begin
      o_result = rounded[PRE_W] ? {1'b1, {(W - 1) {1'b0}}} : {1'b0, {(W - 1) {1'b1}}};
    end
    if (rounded[PRE_W:OUT2_W-1] != '0 && rounded[PRE_W:OUT2_W-1] != '1) begin
      o_result2 = rounded[PRE_W] ? {1'b1, {(OUT2_W - 1) {1'b0}}} : {1'b0, {(OUT2_W - 1) {1'b1}}};
    end
  end

  assign o_valid = valid_r[PIPE-1] && last_r[PIPE-1];
  assign o_tag   = tag_r[PIPE-1];
  assign o_busy  = valid_r != '0;

`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[SUM_STAGE] |->
      shift_r[SUM_STAGE] >= exp_t'(T_MIN) && shift_r[SUM_STAGE] <= exp_t'(T_MAX));

  a_job_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue && !i_first |->
      valid_r[0] && !last_r[0]);
`endif

endmodule
