module tic_eq_solve_mul #(
    parameter  int OP_W   = 48,
    localparam int PIECE  = 16,
    localparam int PIECES = (OP_W + PIECE - 1) / PIECE,
    localparam int EXT_W  = PIECES * PIECE,
    localparam int PP_W   = 2 * PIECE + 2,
    localparam int SUM_W  = PP_W + 2,
    localparam int PROD_W = 2 * OP_W
) (
    input  logic                     i_clk,
    input  logic signed [  OP_W-1:0] i_a,
    input  logic signed [  OP_W-1:0] i_b,
    output logic signed [PROD_W-1:0] o_prod
);

  localparam int WEIGHTS = 2 * PIECES - 1;

  // operands, sign-extended to whole pieces
  logic signed [ EXT_W-1:0] a_r;
  logic signed [ EXT_W-1:0] b_r;

  // partial products, the top piece signed and the lower pieces unsigned
  logic signed [  PP_W-1:0] pp_r      [ PIECES] [PIECES];

  // partial products summed by weight
  logic signed [ SUM_W-1:0] weight_r  [WEIGHTS];

  logic signed [ SUM_W-1:0] weight_sum[WEIGHTS];
  logic signed [PROD_W-1:0] prod_sum;
  logic signed [PROD_W-1:0] prod_r;

  function automatic logic signed [PIECE:0] piece(input logic signed [EXT_W-1:0] value,
                                                  input int index);
    logic [PIECE-1:0] bits;
    bits = value[index*PIECE+:PIECE];
    if (index == PIECES - 1) begin
      return {bits[PIECE-1], bits};
    end
    return {1'b0, bits};
  endfunction

  always_ff @(posedge i_clk) begin
    a_r <= EXT_W'(i_a);
    b_r <= EXT_W'(i_b);

    for (int i = 0; i < PIECES; i++) begin
      for (int j = 0; j < PIECES; j++) begin
        pp_r[i][j] <= PP_W'(piece(a_r, i) * piece(b_r, j));
      end
    end
  end

  // one carry-save tree and one carry-propagate add per stage
  always_comb begin
    for (int w = 0; w < WEIGHTS; w++) begin
      weight_sum[w] = '0;
      for (int i = 0; i < PIECES; i++) begin
        if (w - i >= 0 && w - i < PIECES) begin
          weight_sum[w] = weight_sum[w] + SUM_W'(pp_r[i][w-i]);
        end
      end
    end
    prod_sum = '0;
    for (int w = 0; w < WEIGHTS; w++) begin
      prod_sum = prod_sum + (PROD_W'(weight_r[w]) <<< (PIECE * w));
    end
  end

  always_ff @(posedge i_clk) begin
    weight_r <= weight_sum;
    prod_r   <= prod_sum;
  end

  assign o_prod = prod_r;

endmodule
