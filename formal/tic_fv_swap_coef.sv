module tic_fv_swap_coef
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_wstart,
    input logic [NUM_CH-1:0][       OFF_W-1:0] i_act_off,
    input logic [NUM_CH-1:0][      GAIN_W-1:0] i_act_gain,
    input logic [NUM_CH-1:0][      SKEW_W-1:0] i_act_skew,
    input logic [NUM_CH-1:0][ OFF_STATE_W-1:0] i_state_off,
    input logic [NUM_CH-1:0][GAIN_STATE_W-1:0] i_state_gain,
    input logic [NUM_CH-1:0][SKEW_STATE_W-1:0] i_state_skew,
    input logic [      31:0]                   i_epoch
);

  localparam int ACT_W = OFF_W + GAIN_W + SKEW_W;
  localparam int STATE_W = OFF_STATE_W + GAIN_STATE_W + SKEW_STATE_W;
  localparam int BANK_W = NUM_CH * (ACT_W + STATE_W);

  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] bank_r;
  logic [      31:0] epoch_r;
  logic              wstart_r;
  logic              epoch_held;
  logic              epoch_stepped;
  logic              bank_held;

  assign bank = {i_act_off, i_act_gain, i_act_skew, i_state_off, i_state_gain, i_state_skew};

  // values before the last edge, reset like the banks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r   <= '0;
      epoch_r  <= '0;
      wstart_r <= 1'b0;
    end else begin
      bank_r   <= bank;
      epoch_r  <= i_epoch;
      wstart_r <= i_wstart;
    end
  end

  assign epoch_held = i_epoch == epoch_r;
  assign epoch_stepped = wstart_r && (i_epoch == epoch_r + 32'd1);
  assign bank_held = bank == bank_r;

`ifdef FORMAL
`ifdef FV_SWAP
  a_fv_epoch_step :
  assert property (@(posedge i_clk) !i_rst_n || epoch_held || epoch_stepped);
  a_fv_bank_with_epoch :
  assert property (@(posedge i_clk) !i_rst_n || bank_held || epoch_stepped);
`endif
`else
  a_fv_epoch_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !epoch_held |-> epoch_stepped);
  a_fv_bank_with_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_held |-> epoch_stepped);
`endif

endmodule
