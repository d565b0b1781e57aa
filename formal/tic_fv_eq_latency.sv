module tic_fv_eq_latency
  import tic_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_out_valid
);

  logic [EQ_LATENCY-1:0] valid_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[EQ_LATENCY-2:0], i_valid};
    end
  end

`ifdef FORMAL
`ifdef FV_EQ_LATENCY
  a_fv_eq_latency :
  assert property (@(posedge i_clk) i_out_valid == (i_rst_n && valid_pipe_r[EQ_LATENCY-1]));
`endif
`else
  a_fv_eq_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid == valid_pipe_r[EQ_LATENCY-1]);
  a_fv_eq_latency_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_out_valid);
`endif

endmodule
