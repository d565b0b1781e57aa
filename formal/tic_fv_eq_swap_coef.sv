module tic_fv_eq_swap_coef
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int EQ_SHAPES = 3
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic [       1:0]                                 i_mode,
    input logic                                              i_apply_pending,
    input logic [NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] i_fg,
    input logic                                              i_commit,
    input logic [SWAP_W-1:0]                                 i_commit_swap,
    input logic [SWAP_W-1:0]                                 i_commit_track,
    input logic [NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] i_shadow,
    input logic [NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] i_coef,
    input logic [NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] i_state,
    input logic [SWAP_W-1:0]                                 i_swap_count,
    input logic [SWAP_W-1:0]                                 i_track_count
);

  localparam int ORDERS = eq_orders(EQ_SHAPES);
  localparam int COEF_BITS = NUM_CH * MAX_ORDERS * COEF_W;
  localparam int STATE_BITS = NUM_CH * MAX_ORDERS * EQ_STATE_W;

  typedef logic [NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] coef_bank_t;
  typedef logic [NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] state_bank_t;

  // nearest 2^-20 step of a state value, a tie up, limited to the order's clamp
  function automatic logic [COEF_W-1:0] round_state(input logic [EQ_STATE_W-1:0] state,
                                                    input int order);
    logic signed [EQ_STATE_W:0] sum;
    logic signed [EQ_STATE_W:0] step;
    logic signed [EQ_STATE_W:0] limit;
    sum   = $signed({state[EQ_STATE_W-1], state}) + (EQ_STATE_W + 1)'(512);
    step  = sum >>> 10;
    limit = (EQ_STATE_W + 1)'(eq_coef_clamp(order));
    if (step > limit) step = limit;
    if (step < -limit) step = -limit;
    return step[COEF_W-1:0];
  endfunction

  coef_bank_t  fg_coef;
  state_bank_t fg_state;
  coef_bank_t  shadow_coef;
  state_bank_t shadow_state;

  // the sets each source would load, orders above P zero
  always_comb begin
    fg_coef = '0;
    fg_state = '0;
    shadow_coef = '0;
    shadow_state = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < ORDERS; p++) begin
        fg_coef[c][p] = i_fg[c][p];
        fg_state[c][p] = EQ_STATE_W'({i_fg[c][p], 10'b0});
        shadow_coef[c][p] = round_state(i_shadow[c][p], p);
        shadow_state[c][p] = i_shadow[c][p];
      end
    end
  end

  // the commit rule, written from the specification
  logic accept;
  logic tracking;

  assign tracking = i_mode == 2'(EQ_MODE_TRACKING);
  assign accept = i_commit && tracking && !i_apply_pending
      && i_commit_swap == i_swap_count && i_commit_track == i_track_count;

  // values before the last edge
  logic        [ COEF_BITS-1:0] coef_r;
  logic        [STATE_BITS-1:0] state_r;
  coef_bank_t                   next_coef_r;
  state_bank_t                  next_state_r;
  logic        [    SWAP_W-1:0] swap_count_r;
  logic        [    SWAP_W-1:0] track_count_r;
  logic                         applied_r;
  logic                         committed_r;
  logic                         tracking_r;
  logic                         left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r        <= '0;
      state_r       <= '0;
      next_coef_r   <= '0;
      next_state_r  <= '0;
      swap_count_r  <= '0;
      track_count_r <= '0;
      applied_r     <= 1'b0;
      committed_r   <= 1'b0;
      tracking_r    <= 1'b0;
      left_r        <= 1'b0;
    end else begin
      coef_r        <= i_coef;
      state_r       <= i_state;
      next_coef_r   <= i_apply_pending ? fg_coef : shadow_coef;
      next_state_r  <= i_apply_pending ? fg_state : shadow_state;
      swap_count_r  <= i_swap_count;
      track_count_r <= i_track_count;
      applied_r     <= i_apply_pending;
      committed_r   <= accept;
      tracking_r    <= tracking;
      left_r        <= tracking_r && !tracking;
    end
  end

  logic swapped;
  logic count_ok;
  logic track_ok;
  logic bank_held;
  logic bank_loaded;

  assign swapped = applied_r || committed_r;
  assign count_ok = i_swap_count == swap_count_r + SWAP_W'(swapped);
  assign track_ok = i_track_count == track_count_r + SWAP_W'(left_r);
  assign bank_held = i_coef == coef_r && i_state == state_r;
  assign bank_loaded = i_coef == next_coef_r && i_state == next_state_r;

`ifdef FORMAL
`ifdef FV_EQ_SWAP
  a_fv_eq_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_fv_eq_track :
  assert property (@(posedge i_clk) !i_rst_n || track_ok);
  a_fv_eq_bank_held :
  assert property (@(posedge i_clk) !i_rst_n || swapped || bank_held);
  a_fv_eq_bank_loaded :
  assert property (@(posedge i_clk) !i_rst_n || !swapped || bank_loaded);
`endif
`else
  a_fv_eq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_fv_eq_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_ok);
  a_fv_eq_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swapped |-> bank_held);
  a_fv_eq_bank_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swapped |-> bank_loaded);
`endif

endmodule
