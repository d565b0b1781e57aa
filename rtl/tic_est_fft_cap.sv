module tic_est_fft_cap
  import tic_pkg::*;
  import tic_est_tables_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_cap_we,
    input  logic [EST_WORDS_LOG2-1:0]              i_cap_addr,
    input  logic [         LANES-1:0][    S_W-1:0] i_cap_data,
    input  logic                                   i_rd_en,
    input  logic [EST_WORDS_LOG2-1:0]              i_rd_addr,
    output logic [         LANES-1:0][EST_X_W-1:0] o_rd_data,
    output logic                                   o_pending,
    output logic [               1:0]              o_sg
);

  localparam int WORDS = 1 << EST_WORDS_LOG2;
  localparam int PROD_W = S_W + EST_WIN_W;
  localparam int X_SHIFT = 12;
  localparam int RAM_W = LANES * EST_X_W;

  typedef logic signed [S_W-1:0] s_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [EST_X_W-1:0] x_t;

  // window operands
  logic                      we1_r;
  logic [EST_WORDS_LOG2-1:0] addr1_r;
  s_t                        s1_r    [LANES];
  logic [     EST_WIN_W-1:0] win1_r  [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we1_r <= 1'b0;
    end else begin
      we1_r <= i_cap_we;
    end
  end

  always_ff @(posedge i_clk) begin
    addr1_r <= i_cap_addr;
    for (int l = 0; l < LANES; l++) begin
      s1_r[l]   <= s_t'(i_cap_data[l]);
      win1_r[l] <= EST_WIN[{i_cap_addr, LANE_W'(l)}];
    end
  end

  // products
  logic                       we2_r;
  logic  [EST_WORDS_LOG2-1:0] addr2_r;
  prod_t                      prod2_r [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we2_r <= 1'b0;
    end else begin
      we2_r <= we1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    addr2_r <= addr1_r;
    for (int l = 0; l < LANES; l++) begin
      prod2_r[l] <= s1_r[l] * $signed({1'b0, win1_r[l]});
    end
  end

  // rounding to x
  logic                       we3_r;
  logic  [EST_WORDS_LOG2-1:0] addr3_r;
  x_t                         x3_r    [LANES];
  prod_t                      x_sum   [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      x_sum[l] = prod2_r[l] + prod_t'(1 << (X_SHIFT - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we3_r <= 1'b0;
    end else begin
      we3_r <= we2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    addr3_r <= addr2_r;
    for (int l = 0; l < LANES; l++) begin
      x3_r[l] <= x_t'(x_sum[l] >>> X_SHIFT);
    end
  end

  // capture buffer
  logic [         RAM_W-1:0] ram_wdata;
  logic [         RAM_W-1:0] ram_rdata;
  logic [EST_WORDS_LOG2-1:0] ram_addr;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ram_wdata[l*EST_X_W+:EST_X_W] = x3_r[l];
      o_rd_data[l] = ram_rdata[l*EST_X_W+:EST_X_W];
    end
  end

  assign ram_addr = we3_r ? addr3_r : i_rd_addr;

  tic_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (we3_r || i_rd_en),
      .i_we   (we3_r),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // range of every stored word, for the first stage shift
  logic [WORDS-1:0] above13_r;
  logic [WORDS-1:0] above14_r;
  logic             word_above13;
  logic             word_above14;

  always_comb begin
    word_above13 = 1'b0;
    word_above14 = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      word_above13 |= (x3_r[l] < -x_t'(1 << 13)) || (x3_r[l] >= x_t'(1 << 13));
      word_above14 |= (x3_r[l] < -x_t'(1 << 14)) || (x3_r[l] >= x_t'(1 << 14));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above13_r <= '0;
      above14_r <= '0;
    end else if (we3_r) begin
      above13_r[addr3_r] <= word_above13;
      above14_r[addr3_r] <= word_above14;
    end
  end

  assign o_pending = we1_r || we2_r || we3_r;
  assign o_sg = (|above14_r) ? 2'd2 : (|above13_r) ? 2'd1 : 2'd0;

`ifndef SYNTHESIS
  logic x_in_range;

  always_comb begin
    x_in_range = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      x_in_range &= (x3_r[l] >= -x_t'(32767)) && (x3_r[l] <= x_t'(32759));
    end
  end

  a_read_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(we3_r && i_rd_en));

  a_x_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we3_r |-> x_in_range);
`endif

endmodule
