module tic_est_fft_win
  import tic_pkg::*;
  import tic_est_tables_pkg::*;
#(
    parameter int INFO_W  = 16,
    parameter int SAMPLES = 8
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic                                                          i_valid,
    input  logic [                               INFO_W-1:0]              i_info,
    input  logic [EST_WORDS_LOG2+LANE_W-$clog2(SAMPLES)-1:0]              i_index,
    input  logic [                              SAMPLES-1:0][    S_W-1:0] i_s,
    output logic                                                          o_valid,
    output logic [                               INFO_W-1:0]              o_info,
    output logic [                              SAMPLES-1:0][EST_X_W-1:0] o_x
);

  localparam int PROD_W = S_W + EST_WIN_W;
  localparam int X_SHIFT = 12;

  typedef logic signed [S_W-1:0] s_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // operands, sample k is s[SAMPLES * i_index + k]
  logic                 valid1_r;
  logic [   INFO_W-1:0] info1_r;
  s_t                   s1_r     [SAMPLES];
  logic [EST_WIN_W-1:0] win1_r   [SAMPLES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    info1_r <= i_info;
    for (int k = 0; k < SAMPLES; k++) begin
      s1_r[k]   <= s_t'(i_s[k]);
      win1_r[k] <= EST_WIN[SAMPLES*int'(i_index)+k];
    end
  end

  // products
  logic               valid2_r;
  logic  [INFO_W-1:0] info2_r;
  prod_t              prod2_r  [SAMPLES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    info2_r <= info1_r;
    for (int k = 0; k < SAMPLES; k++) begin
      prod2_r[k] <= s1_r[k] * $signed({1'b0, win1_r[k]});
    end
  end

  // rounding to x
  prod_t x_sum[SAMPLES];

  always_comb begin
    for (int k = 0; k < SAMPLES; k++) begin
      x_sum[k] = prod2_r[k] + prod_t'(1 << (X_SHIFT - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_info <= info2_r;
    for (int k = 0; k < SAMPLES; k++) begin
      o_x[k] <= EST_X_W'(x_sum[k] >>> X_SHIFT);
    end
  end

`ifndef SYNTHESIS
  logic x_in_range;

  always_comb begin
    x_in_range = 1'b1;
    for (int k = 0; k < SAMPLES; k++) begin
      x_in_range &= ($signed(o_x[k]) >= -32767) && ($signed(o_x[k]) <= 32759);
    end
  end

  a_x_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> x_in_range);
`endif

endmodule
