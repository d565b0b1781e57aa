module tic_loop_solve_mul #(
    parameter  int OP_W   = 32,
    localparam int PROD_W = 2 * OP_W,
    localparam int HALF_W = OP_W / 2
) (
    input  logic                     i_clk,
    input  logic signed [  OP_W-1:0] i_a,
    input  logic signed [  OP_W-1:0] i_b,
    output logic signed [PROD_W-1:0] o_prod
);

  // operands
  logic signed [    OP_W-1:0] a_r;
  logic signed [    OP_W-1:0] b_r;

  // partial products, upper halves signed and lower halves unsigned
  logic signed [2*HALF_W-1:0] hh_r;
  logic signed [  2*HALF_W:0] hl_r;
  logic signed [  2*HALF_W:0] lh_r;
  logic        [2*HALF_W-1:0] ll_r;

  // cross sum and the two outer products side by side
  logic signed [2*HALF_W+1:0] mid_r;
  logic signed [  PROD_W-1:0] outer_r;

  logic signed [  PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;

    hh_r <= signed'(a_r[OP_W-1:HALF_W]) * signed'(b_r[OP_W-1:HALF_W]);
    hl_r <= signed'(a_r[OP_W-1:HALF_W]) * signed'({1'b0, b_r[HALF_W-1:0]});
    lh_r <= signed'({1'b0, a_r[HALF_W-1:0]}) * signed'(b_r[OP_W-1:HALF_W]);
    ll_r <= a_r[HALF_W-1:0] * b_r[HALF_W-1:0];

    mid_r <= (2 * HALF_W + 2)'(hl_r) + (2 * HALF_W + 2)'(lh_r);
    outer_r <= {hh_r, ll_r};

    prod_r <= outer_r + (PROD_W'(mid_r) <<< HALF_W);
  end

  assign o_prod = prod_r;

endmodule
