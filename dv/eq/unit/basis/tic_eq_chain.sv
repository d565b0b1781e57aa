module tic_eq_chain
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int IN_W = 16,
    parameter int EQ_SHAPES = 3,
    parameter int BASIS_TAPS = 15
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic [EQ_LANES-1:0][      IN_W-1:0]             i_data,
    input  logic [EQ_LANES-1:0]                             i_ovr,
    input  logic                                            i_bypass,
    input  logic [  NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] i_coef,
    input  logic [  SWAP_W-1:0]                             i_set,
    output logic                                            o_valid,
    output logic [EQ_LANES-1:0][  EQ_OUT_W-1:0]             o_data,
    output logic [EQ_LANES-1:0]                             o_ovr,
    output logic [  SWAP_W-1:0]                             o_set,
    output logic                                            o_bypass,
    output logic [  NUM_CH-1:0]                             o_sat_ch,
    output logic [  NUM_CH-1:0]                             o_ovr_ch,
    output logic                                            o_basis_valid,
    output logic [EQ_LANES-1:0][  MAX_SHAPES:0][   B_W-1:0] o_basis_b
);

  logic                         in_valid;
  logic [EQ_LANES-1:0][X_W-1:0] in_x;
  logic [EQ_LANES-1:0]          in_ovr;
  logic                         in_bypass;
  logic [EQ_LANES-1:0][X_W-1:0] basis_x;
  logic [EQ_LANES-1:0]          basis_ovr;
  logic                         basis_bypass;

  tic_eq_in #(
      .NUM_CH(NUM_CH),
      .IN_W  (IN_W)
  ) u_in (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_data  (i_data),
      .i_ovr   (i_ovr),
      .i_bypass(i_bypass),
      .o_valid (in_valid),
      .o_x     (in_x),
      .o_ovr   (in_ovr),
      .o_bypass(in_bypass),
      .o_ovr_ch(o_ovr_ch)
  );

  tic_eq_basis #(
      .EQ_SHAPES (EQ_SHAPES),
      .BASIS_TAPS(BASIS_TAPS)
  ) u_basis (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (in_valid),
      .i_x     (in_x),
      .i_ovr   (in_ovr),
      .i_bypass(in_bypass),
      .o_valid (o_basis_valid),
      .o_x     (basis_x),
      .o_b     (o_basis_b),
      .o_ovr   (basis_ovr),
      .o_bypass(basis_bypass)
  );

  tic_eq_apply #(
      .NUM_CH   (NUM_CH),
      .EQ_SHAPES(EQ_SHAPES)
  ) u_apply (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (o_basis_valid),
      .i_x     (basis_x),
      .i_b     (o_basis_b),
      .i_ovr   (basis_ovr),
      .i_bypass(basis_bypass),
      .i_coef  (i_coef),
      .i_set   (i_set),
      .o_valid (o_valid),
      .o_data  (o_data),
      .o_ovr   (o_ovr),
      .o_set   (o_set),
      .o_bypass(o_bypass),
      .o_sat_ch(o_sat_ch)
  );

endmodule
