module tic_fv_eq_top
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 4,
    parameter int IN_W = 10,
    parameter int EQ_SHAPES = 2,
    parameter int BASIS_TAPS = 7
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_valid,
    input logic [     EQ_LANES-1:0][IN_W-1:0] i_data,
    input logic [     EQ_LANES-1:0]           i_ovr,
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic [EQ_APB_ADDR_W-1:0]           i_paddr,
    input logic [             31:0]           i_pwdata,
    input logic [              3:0]           i_pstrb,
    input logic [              2:0]           i_pprot
);

  logic                              valid;
  logic [EQ_LANES-1:0][EQ_OUT_W-1:0] data;
  logic [EQ_LANES-1:0]               ovr;
  logic [        31:0]               prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              irq;
  logic                              init_r;

  tic_eq_top #(
      .NUM_CH    (NUM_CH),
      .IN_W      (IN_W),
      .EQ_SHAPES (EQ_SHAPES),
      .BASIS_TAPS(BASIS_TAPS)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_data   (i_data),
      .i_ovr    (i_ovr),
      .o_valid  (valid),
      .o_data   (data),
      .o_ovr    (ovr),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_irq    (irq)
  );

  // the proof starts in reset
  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

endmodule
