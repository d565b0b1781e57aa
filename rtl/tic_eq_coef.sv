module tic_eq_coef
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int EQ_SHAPES = 3
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  eq_mode_e                                                      i_mode,
    input  logic                                                          i_apply,
    input  logic     [        NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] i_fg,
    input  logic                                                          i_shd_we,
    input  logic     [$clog2(NUM_CH)-1:0]                                 i_shd_ch,
    input  logic     [    EQ_ORDER_W-1:0]                                 i_shd_order,
    input  logic     [    EQ_STATE_W-1:0]                                 i_shd_state,
    input  logic                                                          i_commit,
    input  logic     [        SWAP_W-1:0]                                 i_commit_swap,
    input  logic     [        SWAP_W-1:0]                                 i_commit_track,
    output logic     [        NUM_CH-1:0][MAX_ORDERS-1:0][    COEF_W-1:0] o_coef,
    output logic     [        NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] o_state,
    output logic     [        SWAP_W-1:0]                                 o_swap_count,
    output logic     [        SWAP_W-1:0]                                 o_track_count,
    output logic                                                          o_swap,
    output logic                                                          o_apply_pending,
    output logic     [     EQ_DROP_W-1:0]                                 o_drop_count
);

  localparam int ORDERS = eq_orders(EQ_SHAPES);
  localparam int ROUND_W = EQ_STATE_W + 1;
  localparam int WHOLE_W = ROUND_W - EQ_STATE_FRAC;
  localparam int HALF = 1 << (EQ_STATE_FRAC - 1);

  typedef logic [NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] coef_bank_t;
  typedef logic [NUM_CH-1:0][MAX_ORDERS-1:0][EQ_STATE_W-1:0] state_bank_t;

  // swap decision
  logic                 tracking;
  logic                 tracking_r;
  logic                 apply_pending_r;
  logic                 tag_match;
  logic                 apply_swap;
  logic                 commit_swap;
  logic                 commit_drop;
  logic                 swap;
  logic [   SWAP_W-1:0] swap_count_r;
  logic [   SWAP_W-1:0] track_count_r;
  logic [EQ_DROP_W-1:0] drop_count_r;

  assign tracking = i_mode == EQ_MODE_TRACKING;
  assign tag_match = (i_commit_swap == swap_count_r) && (i_commit_track == track_count_r);
  assign apply_swap = apply_pending_r;

  // an apply takes the cycle, so a commit that meets it is refused
  assign commit_swap = i_commit & tracking & tag_match & ~apply_pending_r;
  assign commit_drop = i_commit & ~commit_swap;
  assign swap = apply_swap | commit_swap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r      <= 1'b0;
      apply_pending_r <= 1'b0;
      swap_count_r    <= '0;
      track_count_r   <= '0;
      drop_count_r    <= '0;
    end else begin
      tracking_r      <= tracking;
      apply_pending_r <= i_apply;
      if (swap) begin
        swap_count_r <= swap_count_r + 1'b1;
      end
      if (tracking_r && !tracking) begin
        track_count_r <= track_count_r + 1'b1;
      end
      if (commit_drop && !(&drop_count_r)) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  // banks
  state_bank_t shd_r;
  state_bank_t shd_nxt;
  state_bank_t state_r;
  state_bank_t state_nxt;
  coef_bank_t  act_r;
  coef_bank_t  act_nxt;
  coef_bank_t  round_shd;
  coef_bank_t  fg_act;
  state_bank_t fg_state;

  always_comb begin
    shd_nxt = shd_r;
    if (i_shd_we && 32'(i_shd_order) < ORDERS) begin
      shd_nxt[i_shd_ch][i_shd_order] = i_shd_state;
    end
  end

  // round the shadow to the active lsb and hold it within the order's clamp
  always_comb begin
    logic signed [ROUND_W-1:0] sum;
    logic signed [WHOLE_W-1:0] whole;
    logic signed [WHOLE_W-1:0] limit;
    logic        [ COEF_W-1:0] fg;
    round_shd = '0;
    fg_act    = '0;
    fg_state  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < ORDERS; p++) begin
        limit = WHOLE_W'(eq_coef_clamp(p));
        sum   = ROUND_W'($signed(shd_r[c][p])) + ROUND_W'(HALF);
        whole = WHOLE_W'(sum >>> EQ_STATE_FRAC);
        if (whole > limit) begin
          whole = limit;
        end else if (whole < -limit) begin
          whole = -limit;
        end
        round_shd[c][p] = whole[COEF_W-1:0];

        fg = i_fg[c][p];
        fg_act[c][p] = fg;
        fg_state[c][p] = {fg, {EQ_STATE_FRAC{1'b0}}};
      end
    end
  end

  always_comb begin
    act_nxt   = act_r;
    state_nxt = state_r;
    if (apply_swap) begin
      act_nxt   = fg_act;
      state_nxt = fg_state;
    end else if (commit_swap) begin
      act_nxt   = round_shd;
      state_nxt = shd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shd_r   <= '0;
      state_r <= '0;
      act_r   <= '0;
    end else begin
      shd_r   <= shd_nxt;
      state_r <= state_nxt;
      act_r   <= act_nxt;
    end
  end

  assign o_coef = act_r;
  assign o_state = state_r;
  assign o_swap_count = swap_count_r;
  assign o_track_count = track_count_r;
  assign o_swap = swap;
  assign o_apply_pending = apply_pending_r;
  assign o_drop_count = drop_count_r;

`ifndef SYNTHESIS
  logic act_legal;
  logic fg_legal;
  logic unused_zero;

  always_comb begin
    act_legal   = 1'b1;
    fg_legal    = 1'b1;
    unused_zero = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < MAX_ORDERS; p++) begin
        if (p < ORDERS) begin
          act_legal = act_legal & eq_coef_legal(act_r[c][p], p);
          fg_legal  = fg_legal & eq_coef_legal(i_fg[c][p], p);
        end else if (act_r[c][p] != '0 || state_r[c][p] != '0) begin
          unused_zero = 1'b0;
        end
      end
    end
  end

  a_bank_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swap |=> $stable(
      act_r
  ) && $stable(
      state_r
  ));

  a_swap_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |=> swap_count_r == $past(
      swap_count_r
  ) + 1'b1);

  a_swap_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swap |=> $stable(swap_count_r));

  a_swap_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(apply_swap && commit_swap));

  a_commit_needs_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_swap |-> tracking);

  a_apply_loads_fg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_swap |=> act_r == $past(
      fg_act
  ) && state_r == $past(
      fg_state
  ));

  a_active_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_legal);

  a_unused_orders_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unused_zero);

  a_fg_legal_at_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_swap |-> fg_legal);

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mode != 2'd3);

  a_shadow_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shd_we |-> 32'(i_shd_ch) < NUM_CH && 32'(i_shd_order) < ORDERS);
`endif

endmodule
