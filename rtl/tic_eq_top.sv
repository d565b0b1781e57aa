module tic_eq_top
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int IN_W = 16,
    parameter int EQ_SHAPES = 3,
    parameter int BASIS_TAPS = 15
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic [     EQ_LANES-1:0][    IN_W-1:0] i_data,
    input  logic [     EQ_LANES-1:0]               i_ovr,
    output logic                                   o_valid,
    output logic [     EQ_LANES-1:0][EQ_OUT_W-1:0] o_data,
    output logic [     EQ_LANES-1:0]               o_ovr,
    input  logic                                   i_psel,
    input  logic                                   i_penable,
    input  logic                                   i_pwrite,
    input  logic [EQ_APB_ADDR_W-1:0]               i_paddr,
    input  logic [             31:0]               i_pwdata,
    input  logic [              3:0]               i_pstrb,
    input  logic [              2:0]               i_pprot,
    output logic [             31:0]               o_prdata,
    output logic                                   o_pready,
    output logic                                   o_pslverr,
    output logic                                   o_irq
);

  localparam int CH_W = $clog2(NUM_CH);

  // elaboration checks
  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end
  if (IN_W < 10 || IN_W > 16) begin : g_bad_in_w
    $error("IN_W must be 10 to 16");
  end
  if (!(EQ_SHAPES == 2 || EQ_SHAPES == 3)) begin : g_bad_eq_shapes
    $error("EQ_SHAPES must be 2 or 3");
  end
  if (BASIS_TAPS < 7 || BASIS_TAPS > 23 || BASIS_TAPS % 2 != 1) begin : g_bad_basis_taps
    $error("BASIS_TAPS must be odd, 7 to 23");
  end

  // configuration
  eq_mode_e                                                 mode;
  logic                                                     bypass;
  logic                                                     apply_req;
  logic     [   NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] fg;

  // coefficient banks
  logic     [   NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] coef;
  logic     [   NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] state;
  logic     [   SWAP_W-1:0]                                 swap_count;
  logic     [   SWAP_W-1:0]                                 track_count;
  logic                                                     swap;
  logic                                                     apply_pending;
  logic     [EQ_DROP_W-1:0]                                 drop_count;

  // datapath
  logic                                                     x_valid;
  logic     [ EQ_LANES-1:0][       X_W-1:0]                 x;
  logic     [ EQ_LANES-1:0]                                 x_ovr;
  logic                                                     x_bypass;
  logic     [   NUM_CH-1:0]                                 ovr_ch;
  logic                                                     b_valid;
  logic     [ EQ_LANES-1:0][       X_W-1:0]                 b_x;
  logic     [ EQ_LANES-1:0][  MAX_SHAPES:0][       B_W-1:0] b;
  logic     [ EQ_LANES-1:0]                                 b_ovr;
  logic                                                     b_bypass;
  logic                                                     y_valid;
  logic     [ EQ_LANES-1:0][  EQ_OUT_W-1:0]                 y;
  logic     [ EQ_LANES-1:0]                                 y_ovr;
  logic     [   SWAP_W-1:0]                                 y_set;
  logic                                                     y_bypass;
  logic     [   NUM_CH-1:0]                                 sat_ch;

  tic_eq_regs #(
      .NUM_CH    (NUM_CH),
      .IN_W      (IN_W),
      .EQ_SHAPES (EQ_SHAPES),
      .BASIS_TAPS(BASIS_TAPS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .o_mode         (mode),
      .o_apply        (apply_req),
      .o_fg           (fg),
      .i_act          (coef),
      .i_swap_count   (swap_count),
      .i_apply_pending(apply_pending),
      .i_drop_count   (drop_count),
      .i_ovr_ch       (ovr_ch),
      .i_sat_ch       (sat_ch)
  );

  // the loop side is wired together with the estimator
  tic_eq_coef #(
      .NUM_CH   (NUM_CH),
      .EQ_SHAPES(EQ_SHAPES)
  ) u_coef (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mode         (mode),
      .i_apply        (apply_req),
      .i_fg           (fg),
      .i_shd_we       (1'b0),
      .i_shd_ch       (CH_W'(0)),
      .i_shd_order    (EQ_ORDER_W'(0)),
      .i_shd_state    (EQ_STATE_W'(0)),
      .i_commit       (1'b0),
      .i_commit_swap  (SWAP_W'(0)),
      .i_commit_track (SWAP_W'(0)),
      .o_coef         (coef),
      .o_state        (state),
      .o_swap_count   (swap_count),
      .o_track_count  (track_count),
      .o_swap         (swap),
      .o_apply_pending(apply_pending),
      .o_drop_count   (drop_count)
  );

  assign bypass = mode == EQ_MODE_BYPASS;

  tic_eq_in #(
      .NUM_CH(NUM_CH),
      .IN_W  (IN_W)
  ) u_in (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_data  (i_data),
      .i_ovr   (i_ovr),
      .i_bypass(bypass),
      .o_valid (x_valid),
      .o_x     (x),
      .o_ovr   (x_ovr),
      .o_bypass(x_bypass),
      .o_ovr_ch(ovr_ch)
  );

  tic_eq_basis #(
      .EQ_SHAPES (EQ_SHAPES),
      .BASIS_TAPS(BASIS_TAPS)
  ) u_basis (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (x_valid),
      .i_x     (x),
      .i_ovr   (x_ovr),
      .i_bypass(x_bypass),
      .o_valid (b_valid),
      .o_x     (b_x),
      .o_b     (b),
      .o_ovr   (b_ovr),
      .o_bypass(b_bypass)
  );

  tic_eq_apply #(
      .NUM_CH   (NUM_CH),
      .EQ_SHAPES(EQ_SHAPES)
  ) u_apply (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (b_valid),
      .i_x     (b_x),
      .i_b     (b),
      .i_ovr   (b_ovr),
      .i_bypass(b_bypass),
      .i_coef  (coef),
      .i_set   (swap_count),
      .o_valid (y_valid),
      .o_data  (y),
      .o_ovr   (y_ovr),
      .o_set   (y_set),
      .o_bypass(y_bypass),
      .o_sat_ch(sat_ch)
  );

  // stream outputs, held low while in reset
  assign o_valid = y_valid & i_rst_n;
  assign o_data  = y;
  assign o_ovr   = y_ovr & {EQ_LANES{i_rst_n}};

  // loop state, counters and the output set tag are used by the loop and the proofs
  logic unused;
  assign unused = ^{state, track_count, swap, y_set, y_bypass};

`ifndef SYNTHESIS
  logic [EQ_LATENCY-1:0] valid_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[EQ_LATENCY-2:0], i_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_valid == valid_pipe_r[EQ_LATENCY-1]);

  // a word's set is the swap count in the cycle its coefficients are read
  logic [EQ_LATENCY-EQ_COEF_READ-1:0][SWAP_W-1:0] set_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_pipe_r <= '0;
    end else begin
      set_pipe_r <= {set_pipe_r[EQ_LATENCY-EQ_COEF_READ-2:0], swap_count};
    end
  end

  a_word_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_set == set_pipe_r[EQ_LATENCY-EQ_COEF_READ-1]);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid && !o_pready && !o_irq);
`endif

endmodule
