module tic_fv_eq_swap_apply
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int EQ_SHAPES = 3
) (
    input logic                                                      i_clk,
    input logic                                                      i_rst_n,
    input logic                                                      i_bypass,
    input logic [  NUM_CH-1:0][          MAX_ORDERS-1:0][COEF_W-1:0] i_coef,
    input logic [  SWAP_W-1:0]                                       i_set,
    input logic [EQ_LANES-1:0][eq_orders(EQ_SHAPES)-1:0][COEF_W-1:0] i_coef_use,
    input logic [  SWAP_W-1:0]                                       i_out_set
);

  localparam int ORDERS = eq_orders(EQ_SHAPES);
  localparam int DEPTH = EQ_APPLY_STAGES;

  logic [EQ_LANES-1:0][    ORDERS-1:0][COEF_W-1:0] expect_use;
  logic [  NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] coef_r;
  logic [  SWAP_W-1:0]                             set_r;
  logic [   DEPTH-1:0][    SWAP_W-1:0]             set_pipe_r;

  // every lane's products take its channel's coefficients from the bank of this cycle
  always_comb begin
    for (int l = 0; l < EQ_LANES; l++) begin
      for (int p = 0; p < ORDERS; p++) begin
        expect_use[l][p] = i_bypass ? '0 : i_coef[l%NUM_CH][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r     <= '0;
      set_r      <= '0;
      set_pipe_r <= '0;
    end else begin
      coef_r     <= i_coef;
      set_r      <= i_set;
      set_pipe_r <= {set_pipe_r[DEPTH-2:0], i_set};
    end
  end

  logic bank_of_set;
  logic read_once;
  logic set_travels;

  assign bank_of_set = i_set != set_r || i_coef == coef_r;
  assign read_once   = i_coef_use == expect_use;
  assign set_travels = i_out_set == set_pipe_r[DEPTH-1];

`ifdef FORMAL
`ifdef FV_EQ_SWAP
  a_fv_eq_bank_of_set :
  assert property (@(posedge i_clk) !i_rst_n || bank_of_set);
  a_fv_eq_read_once :
  assert property (@(posedge i_clk) !i_rst_n || read_once);
  a_fv_eq_set_travels :
  assert property (@(posedge i_clk) !i_rst_n || set_travels);
`endif
`else
  a_fv_eq_bank_of_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_of_set);
  a_fv_eq_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_once);
  a_fv_eq_set_travels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_travels);
`endif

endmodule
