module tic_fv_eq_coef
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 4,
    parameter int EQ_SHAPES = 2
) (
    input logic                                                  i_clk,
    input logic                                                  i_rst_n,
    input logic [               1:0]                             i_mode,
    input logic                                                  i_apply,
    input logic [        NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] i_fg,
    input logic                                                  i_shd_we,
    input logic [$clog2(NUM_CH)-1:0]                             i_shd_ch,
    input logic [    EQ_ORDER_W-1:0]                             i_shd_order,
    input logic [    EQ_STATE_W-1:0]                             i_shd_state,
    input logic                                                  i_commit,
    input logic [        SWAP_W-1:0]                             i_commit_swap,
    input logic [        SWAP_W-1:0]                             i_commit_track
);

  logic [   NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] coef;
  logic [   NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] state;
  logic [   SWAP_W-1:0]                                 swap_count;
  logic [   SWAP_W-1:0]                                 track_count;
  logic                                                 swap;
  logic                                                 apply_pending;
  logic [EQ_DROP_W-1:0]                                 drop_count;
  logic                                                 init_r;

  // the loop side is free here, because the top level ties it off
  tic_eq_coef #(
      .NUM_CH   (NUM_CH),
      .EQ_SHAPES(EQ_SHAPES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mode         (eq_mode_e'(i_mode)),
      .i_apply        (i_apply),
      .i_fg           (i_fg),
      .i_shd_we       (i_shd_we),
      .i_shd_ch       (i_shd_ch),
      .i_shd_order    (i_shd_order),
      .i_shd_state    (i_shd_state),
      .i_commit       (i_commit),
      .i_commit_swap  (i_commit_swap),
      .i_commit_track (i_commit_track),
      .o_coef         (coef),
      .o_state        (state),
      .o_swap_count   (swap_count),
      .o_track_count  (track_count),
      .o_swap         (swap),
      .o_apply_pending(apply_pending),
      .o_drop_count   (drop_count)
  );

  // the top-level proofs bind this checker, here it is placed with the unit alone
  tic_fv_eq_swap_coef #(
      .NUM_CH   (NUM_CH),
      .EQ_SHAPES(EQ_SHAPES)
  ) u_fv_eq_swap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mode         (i_mode),
      .i_apply_pending(apply_pending),
      .i_fg           (i_fg),
      .i_commit       (i_commit),
      .i_commit_swap  (i_commit_swap),
      .i_commit_track (i_commit_track),
      .i_shadow       (u_dut.shd_r),
      .i_coef         (coef),
      .i_state        (state),
      .i_swap_count   (swap_count),
      .i_track_count  (track_count)
  );

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

endmodule
