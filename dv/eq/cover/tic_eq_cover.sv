// the cover modules of every equalizer unit share this file, each bound into its own unit
/* verilator lint_off DECLFILENAME */

module tic_eq_cover_top
  import tic_eq_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_valid,
    input logic [EQ_LANES-1:0] i_ovr,
    input logic [         1:0] i_mode,
    input logic                i_out_valid,
    input logic                i_apply_pending
);

  logic       rst_r;
  logic [1:0] mode_r;

  always_ff @(posedge i_clk) begin
    rst_r  <= i_rst_n;
    mode_r <= i_mode;
  end

  // words in each mode
  cp_eq_word_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_mode == EQ_MODE_BYPASS);
  cp_eq_word_frozen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_mode == EQ_MODE_FROZEN);
  cp_eq_word_tracking :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_mode == EQ_MODE_TRACKING);
  cp_eq_word_enters_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && rst_r && i_mode == EQ_MODE_BYPASS && mode_r != EQ_MODE_BYPASS);
  cp_eq_word_leaves_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && rst_r && i_mode != EQ_MODE_BYPASS && mode_r == EQ_MODE_BYPASS);

  // overrange flags
  cp_eq_ovr_valid_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_ovr != '0);
  cp_eq_ovr_invalid_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid && i_ovr != '0);

  // reset edges
  cp_eq_word_first_cycle :
  cover property (@(posedge i_clk) i_rst_n && !rst_r && i_valid);
  cp_eq_reset_word_in_flight :
  cover property (@(posedge i_clk) !i_rst_n && i_out_valid);
  cp_eq_reset_apply_pending :
  cover property (@(posedge i_clk) !i_rst_n && i_apply_pending);

endmodule

module tic_eq_cover_coef
  import tic_eq_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_mode,
    input logic       i_apply,
    input logic       i_apply_swap,
    input logic       i_commit,
    input logic       i_commit_swap,
    input logic       i_tag_match,
    input logic       i_tracking,
    input logic       i_tracking_r,
    input logic       i_swap,
    input logic       i_swap_count_max
);

  // swap by apply in every mode
  cp_eq_apply_swap_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_swap && i_mode == EQ_MODE_BYPASS);
  cp_eq_apply_swap_frozen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_swap && i_mode == EQ_MODE_FROZEN);
  cp_eq_apply_swap_tracking :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apply_swap && i_mode == EQ_MODE_TRACKING);
  cp_eq_swap_count_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap && i_swap_count_max);

  // loop commits, accepted and refused for each reason
  cp_eq_commit_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_swap);
  cp_eq_commit_refused_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && !i_tracking);
  cp_eq_commit_refused_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_tracking && !i_tag_match);
  cp_eq_commit_refused_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && i_tracking && i_tag_match && i_apply_swap);
  cp_eq_commit_meets_apply_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_swap && i_apply);
  cp_eq_tracking_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tracking_r && !i_tracking);

endmodule

module tic_eq_cover_apply
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_valid,
    input logic                              i_bypass,
    input logic [  SWAP_W-1:0]               i_set,
    input logic                              i_next_valid,
    input logic                              i_next_bypass,
    input logic [  SWAP_W-1:0]               i_next_set,
    input logic                              i_sat_valid,
    input logic [EQ_LANES-1:0]               i_sat,
    input logic [EQ_LANES-1:0][EQ_OUT_W-1:0] i_y
);

  localparam logic [EQ_OUT_W-1:0] HIGH = {1'b0, {(EQ_OUT_W - 1) {1'b1}}};

  // channels seen saturated at each rail since reset
  logic [NUM_CH-1:0] high_seen_r;
  logic [NUM_CH-1:0] low_seen_r;
  logic [NUM_CH-1:0] high_now;
  logic [NUM_CH-1:0] low_now;

  always_comb begin
    high_now = '0;
    low_now  = '0;
    for (int l = 0; l < EQ_LANES; l++) begin
      if (i_sat_valid && i_sat[l] && i_y[l] == HIGH) high_now[l%NUM_CH] = 1'b1;
      if (i_sat_valid && i_sat[l] && i_y[l] != HIGH) low_now[l%NUM_CH] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_seen_r <= '0;
      low_seen_r  <= '0;
    end else begin
      high_seen_r <= high_seen_r | high_now;
      low_seen_r  <= low_seen_r | low_now;
    end
  end

  // saturation of every channel at both rails
  cp_eq_sat_high_every_channel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (high_seen_r | high_now) == '1);
  cp_eq_sat_low_every_channel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (low_seen_r | low_now) == '1);

  // neighbouring words with different sets or modes
  cp_eq_set_changes_between_words :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_next_valid && !i_bypass && !i_next_bypass && i_set != i_next_set);
  cp_eq_bypass_changes_between_words :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_next_valid && i_bypass != i_next_bypass);

endmodule

module tic_eq_cover_regs
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_psel,
    input logic              i_penable,
    input logic [       3:0] i_pstrb,
    input logic              i_pready,
    input logic              i_xfer,
    input logic              i_aligned,
    input logic              i_rd_first,
    input logic              i_rd_done,
    input logic              i_rd_err,
    input logic              i_wr_fire,
    input logic              i_wr_en,
    input logic              i_sel_none,
    input logic              i_sel_ro,
    input logic              i_sel_legal,
    input logic              i_sel_ctrl,
    input logic              i_sel_fg,
    input logic              i_sel_apply,
    input logic              i_sel_sticky_ovr,
    input logic              i_sel_irq_en,
    input logic              i_sel_irq_status,
    input logic [NUM_CH-1:0] i_set_mask,
    input logic              i_set_irq,
    input logic              i_apply,
    input logic [NUM_CH-1:0] i_ovr_ch,
    input logic              i_sat_event,
    input logic [NUM_CH-1:0] i_sticky_ovr,
    input logic [NUM_CH-1:0] i_sticky_osat,
    input logic              i_irq
);

  logic rst_r;
  logic pready_r;
  logic irq_r;

  always_ff @(posedge i_clk) begin
    rst_r    <= i_rst_n;
    pready_r <= i_pready && i_rst_n;
    irq_r    <= i_irq && i_rst_n;
  end

  // completed transfers
  cp_eq_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en);
  cp_eq_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_done && !i_rd_err);
  cp_eq_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pready_r && i_psel && !i_penable);
  cp_eq_partial_strobes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en && i_pstrb != 4'h0 && i_pstrb != 4'hf);

  // error responses
  cp_eq_err_read_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_done && i_rd_err);
  cp_eq_err_write_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_fire && i_sel_none);
  cp_eq_err_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_fire || i_rd_first) && !i_aligned);
  cp_eq_err_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_fire && i_sel_ro);
  cp_eq_err_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_fire && i_sel_ctrl && !i_sel_legal);
  cp_eq_err_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_fire && i_sel_fg && !i_sel_legal);

  // apply, set and clear bits
  cp_eq_apply_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply);
  cp_eq_apply_without_byte0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en && i_sel_apply && !i_pstrb[0]);
  cp_eq_w1c_meets_ovr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en && i_sel_sticky_ovr && (i_set_mask & i_ovr_ch) != '0);
  cp_eq_w1c_meets_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en && i_sel_irq_status && i_set_irq && i_sat_event);
  cp_eq_irq_en_meets_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en && i_sel_irq_en && i_sat_event);

  // sticky bits and the interrupt line
  cp_eq_ovr_every_channel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sticky_ovr == '1);
  cp_eq_osat_every_channel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sticky_osat == '1);
  cp_eq_irq_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r);

  // reset edges
  cp_eq_reset_cuts_transfer :
  cover property (@(posedge i_clk) !i_rst_n && i_xfer);
  cp_eq_reset_irq_high :
  cover property (@(posedge i_clk) !i_rst_n && irq_r);
  cp_eq_setup_first_cycle :
  cover property (@(posedge i_clk) i_rst_n && !rst_r && i_psel && !i_penable);
  cp_eq_access_through_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_r && i_psel && i_penable);

endmodule

module tic_eq_cover_solve
  import tic_eq_pkg::*;
#(
    parameter int ORDERS = 5,
    parameter int MODES  = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_start,
    input logic                  i_cold_restart,
    input logic [    ORDERS-1:0] i_order_en,
    input logic                  i_commit,
    input logic                  i_done,
    input logic [     MODES-1:0] i_held,
    input logic [MAX_ORDERS-1:0] i_clamp,
    input logic                  i_converged
);

  // restarts and starts
  cp_eq_solve_cold_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cold_restart);
  cp_eq_solve_order_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_order_en != '1 && i_order_en != '0);

  // results
  cp_eq_solve_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit);
  cp_eq_solve_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && !i_commit);
  cp_eq_solve_mode_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_held != '0);
  cp_eq_solve_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_clamp != '0);
  cp_eq_solve_converged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_converged);

endmodule

// each model writes its coverage when its final blocks run, because the
// testbenches free a model and its context after every test
module tic_eq_cover_final;

  import "DPI-C" context function void tic_eq_cover_write();

  final tic_eq_cover_write();

endmodule

/* verilator lint_on DECLFILENAME */
