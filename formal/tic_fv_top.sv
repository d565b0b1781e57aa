module tic_fv_top
  import tic_pkg::*;
#(
    parameter int NUM_CH = 4,
    parameter int DATA_W = 10,
    parameter int DIFF_TAPS = 7
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_valid,
    input logic [     LANES-1:0][DATA_W-1:0] i_data,
    input logic [     LANES-1:0]             i_ovr,
    input logic                              i_psel,
    input logic                              i_penable,
    input logic                              i_pwrite,
    input logic [APB_ADDR_W-1:0]             i_paddr,
    input logic [          31:0]             i_pwdata,
    input logic [           3:0]             i_pstrb,
    input logic [           2:0]             i_pprot
);

  logic                        valid;
  logic [LANES-1:0][OUT_W-1:0] data;
  logic [LANES-1:0]            ovr;
  logic [     31:0]            prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;
  logic                        init_r;

  tic_top #(
      .NUM_CH   (NUM_CH),
      .DATA_W   (DATA_W),
      .DIFF_TAPS(DIFF_TAPS)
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

  // cycles since the last window start, saturating
  localparam int GAP_W = $clog2(LATENCY + 1);

  logic             wstart;
  logic [GAP_W-1:0] gap_r;
  logic             spaced;

  assign wstart = u_dut.head_tag.wstart;
  assign spaced = gap_r == GAP_W'(LATENCY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_W'(LATENCY);
    end else if (wstart) begin
      gap_r <= GAP_W'(1);
    end else if (!spaced) begin
      gap_r <= gap_r + GAP_W'(1);
    end
  end

`ifdef FV_SPACING
  a_fv_spacing :
  assert property (@(posedge i_clk) !i_rst_n || !wstart || spaced);
`endif

  // the window counter is cut in this proof, so its start pulse is free but spaced
`ifdef FV_WSTART_FREE
  always_comb begin
    if (i_rst_n && wstart) assume (spaced);
  end
`endif

endmodule
