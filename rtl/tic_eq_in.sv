module tic_eq_in
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int IN_W   = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic [EQ_LANES-1:0][IN_W-1:0] i_data,
    input  logic [EQ_LANES-1:0]           i_ovr,
    input  logic                          i_bypass,
    output logic                          o_valid,
    output logic [EQ_LANES-1:0][ X_W-1:0] o_x,
    output logic [EQ_LANES-1:0]           o_ovr,
    output logic                          o_bypass,
    output logic [  NUM_CH-1:0]           o_ovr_ch
);

  localparam int SHIFT = X_W - IN_W;

  // elaboration checks
  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end
  if (IN_W < 10 || IN_W > X_W) begin : g_bad_in_w
    $error("IN_W must be 10 to 16");
  end

  logic                         accept;
  logic [EQ_LANES-1:0][X_W-1:0] x_nxt;
  logic [EQ_LANES-1:0][X_W-1:0] x_r;
  logic                         valid_r;
  logic [EQ_LANES-1:0]          ovr_r;
  logic                         bypass_r;
  logic [  NUM_CH-1:0]          ovr_ch_nxt;
  logic [  NUM_CH-1:0]          ovr_ch_r;

  // a word in reset or with valid low enters as zero samples
  assign accept = i_valid & i_rst_n;

  for (genvar l = 0; l < EQ_LANES; l++) begin : g_lane
    if (SHIFT == 0) begin : g_full
      assign x_nxt[l] = accept ? i_data[l] : '0;
    end else begin : g_shift
      assign x_nxt[l] = accept ? {i_data[l], {SHIFT{1'b0}}} : '0;
    end
  end

  always_comb begin
    ovr_ch_nxt = '0;
    for (int l = 0; l < EQ_LANES; l++) ovr_ch_nxt[l%NUM_CH] |= i_ovr[l] & i_valid;
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      ovr_r    <= '0;
      bypass_r <= 1'b0;
      ovr_ch_r <= '0;
    end else begin
      valid_r  <= i_valid;
      ovr_r    <= i_ovr & {EQ_LANES{i_valid}};
      bypass_r <= i_bypass;
      ovr_ch_r <= ovr_ch_nxt;
    end
  end

  assign o_valid  = valid_r;
  assign o_x      = x_r;
  assign o_ovr    = ovr_r;
  assign o_bypass = bypass_r;
  assign o_ovr_ch = ovr_ch_r;

`ifndef SYNTHESIS
  logic                         started_r;
  logic                         valid_seen_r;
  logic [EQ_LANES-1:0][X_W-1:0] x_seen_r;
  logic [EQ_LANES-1:0]          ovr_seen_r;
  logic                         bypass_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    valid_seen_r  <= i_valid;
    bypass_seen_r <= i_bypass;
    ovr_seen_r    <= i_ovr;
    for (int l = 0; l < EQ_LANES; l++) begin
      x_seen_r[l] <= X_W'($signed(i_data[l])) <<< SHIFT;
    end
  end

  a_flags_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |->
      o_valid == valid_seen_r && o_bypass == bypass_seen_r
      && o_ovr == (ovr_seen_r & {EQ_LANES{valid_seen_r}}))
  else $error("flags do not leave exactly one cycle after they entered");

  a_flags_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started_r |->
      !o_valid && o_ovr == '0 && !o_bypass && o_ovr_ch == '0)
  else $error("flags not cleared by reset");

  a_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r && o_valid |-> o_x == x_seen_r)
  else $error("x is not the shifted input of a valid word");

  a_x_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_x == '0)
  else $error("x of an invalid word is not zero");

  a_ovr_ch_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ovr_ch != '0 |-> o_valid)
  else $error("channel overrange flagged on an invalid word");
`endif

endmodule
