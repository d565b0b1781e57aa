module tic_fv_swap_diff
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_bypass,
    input logic [NUM_CH-1:0][SKEW_W-1:0] i_act_skew,
    input logic [NUM_CH-1:0][SKEW_W-1:0] i_skew_copy,
    input logic [NUM_CH-1:0][SKEW_W-1:0] i_skew_used
);

  // stage 1 to the skew multiply
  localparam int CARRY = INGEST_STAGES + 3;

  logic [ CARRY-1:0][NUM_CH-1:0][SKEW_W-1:0] skew_carry_r;
  logic [NUM_CH-1:0][SKEW_W-1:0]             skew_set;
  logic [NUM_CH-1:0][SKEW_W-1:0]             skew_applied;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skew_carry_r <= '0;
    end else begin
      skew_carry_r <= {skew_carry_r[CARRY-2:0], i_act_skew};
    end
  end

  assign skew_set = skew_carry_r[CARRY-1];
  assign skew_applied = i_bypass ? '0 : skew_set;

`ifdef FORMAL
`ifdef FV_SWAP
  a_fv_skew_set :
  assert property (@(posedge i_clk) !i_rst_n || i_skew_copy == skew_set);
  a_fv_skew_bypass :
  assert property (@(posedge i_clk) !i_rst_n || i_skew_used == skew_applied);
`endif
`else
  a_fv_skew_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skew_copy == skew_set);
  a_fv_skew_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skew_used == skew_applied);
`endif

endmodule
