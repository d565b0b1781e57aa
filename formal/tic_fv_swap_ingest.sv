module tic_fv_swap_ingest
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [NUM_CH-1:0][ OFF_W-1:0] i_act_off,
    input logic [NUM_CH-1:0][GAIN_W-1:0] i_act_gain,
    input logic [NUM_CH-1:0][ OFF_W-1:0] i_off_used,
    input logic [NUM_CH-1:0][GAIN_W-1:0] i_gain_used
);

  logic [NUM_CH-1:0][GAIN_W-1:0] gain_carry_r;

  // a word's set is the active bank while the word is in stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_carry_r <= '0;
    end else begin
      gain_carry_r <= i_act_gain;
    end
  end

`ifdef FORMAL
`ifdef FV_SWAP
  a_fv_off_set :
  assert property (@(posedge i_clk) !i_rst_n || i_off_used == i_act_off);
  a_fv_gain_set :
  assert property (@(posedge i_clk) !i_rst_n || i_gain_used == gain_carry_r);
`endif
`else
  a_fv_off_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_off_used == i_act_off);
  a_fv_gain_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gain_used == gain_carry_r);
`endif

endmodule
