module tic_ingest
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int DATA_W = 12
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [ LANES-1:0][DATA_W-1:0] i_data,
    input  logic      [ LANES-1:0]             i_ovr,
    input  word_tag_t                          i_tag,
    input  logic      [NUM_CH-1:0][ OFF_W-1:0] i_act_off,
    input  logic      [NUM_CH-1:0][GAIN_W-1:0] i_act_gain,
    output logic      [ LANES-1:0][   Z_W-1:0] o_z,
    output logic      [ LANES-1:0]             o_zsat,
    output logic      [ LANES-1:0]             o_ovr,
    output word_tag_t                          o_tag,
    output logic      [NUM_CH-1:0]             o_ovr_ch
);

  localparam int SH = DATA_W + OFF_FRAC;
  localparam int V_W = DATA_W + OFF_FRAC + 1;
  localparam int PROD_W = V_W + GAIN_W;
  localparam int SUM_W = V_W + GAIN_FRAC + 1;
  localparam int Q_W = SUM_W - SH;
  localparam int Z_MAX = (1 << (Z_W - 1)) - 1;
  localparam int Z_MIN = -(1 << (Z_W - 1));

  // stage 1, input register
  logic                               take;
  logic      [ LANES-1:0][DATA_W-1:0] x_s1_r;
  logic      [ LANES-1:0]             ovr_s1_r;
  logic      [NUM_CH-1:0]             ovr_ch_nxt;
  logic      [NUM_CH-1:0]             ovr_ch_r;
  word_tag_t                          tag_s1_r;

  assign take = i_tag.valid & i_rst_n;

  always_comb begin
    ovr_ch_nxt = '0;
    for (int l = 0; l < LANES; l++) begin
      ovr_ch_nxt[l%NUM_CH] |= i_ovr[l] & take;
    end
  end

  always_ff @(posedge i_clk) begin
    x_s1_r <= take ? i_data : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_s1_r <= '0;
      ovr_ch_r <= '0;
      tag_s1_r <= '0;
    end else begin
      ovr_s1_r <= take ? i_ovr : '0;
      ovr_ch_r <= ovr_ch_nxt;
      tag_s1_r <= i_tag;
    end
  end

  // stage 2, offset subtract
  logic      [NUM_CH-1:0][OFF_W-1:0] off_copy_r;
  logic      [NUM_CH-1:0][OFF_W-1:0] off_set;
  logic      [ LANES-1:0][  V_W-1:0] v_nxt;
  logic      [ LANES-1:0][  V_W-1:0] v_s2_r;
  logic      [ LANES-1:0]            ovr_s2_r;
  word_tag_t                         tag_s2_r;

  // the first word of a window meets the new bank on the active outputs
  assign off_set = tag_s1_r.wstart ? i_act_off : off_copy_r;

  always_comb begin
    logic signed [V_W-1:0] x_scaled;
    logic signed [V_W-1:0] off_lane;
    for (int l = 0; l < LANES; l++) begin
      x_scaled = V_W'($signed(x_s1_r[l])) <<< OFF_FRAC;
      off_lane = tag_s1_r.bypass ? '0 : V_W'($signed(off_set[l%NUM_CH]));
      v_nxt[l] = x_scaled - off_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    v_s2_r <= v_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_copy_r <= '0;
      ovr_s2_r   <= '0;
      tag_s2_r   <= '0;
    end else begin
      if (tag_s1_r.wstart) begin
        off_copy_r <= i_act_off;
      end
      ovr_s2_r <= ovr_s1_r;
      tag_s2_r <= tag_s1_r;
    end
  end

  // stage 3, gain multiply
  logic      [NUM_CH-1:0][GAIN_W-1:0] gain_copy_r;
  logic      [ LANES-1:0][PROD_W-1:0] prod_nxt;
  logic      [ LANES-1:0][PROD_W-1:0] prod_s3_r;
  logic      [ LANES-1:0][   V_W-1:0] v_s3_r;
  logic      [ LANES-1:0]             ovr_s3_r;
  word_tag_t                          tag_s3_r;

  always_comb begin
    logic signed [GAIN_W-1:0] gain_lane;
    for (int l = 0; l < LANES; l++) begin
      gain_lane   = tag_s2_r.bypass ? '0 : $signed(gain_copy_r[l%NUM_CH]);
      prod_nxt[l] = PROD_W'($signed(v_s2_r[l]) * gain_lane);
    end
  end

  always_ff @(posedge i_clk) begin
    prod_s3_r <= prod_nxt;
    v_s3_r    <= v_s2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_copy_r <= '0;
      ovr_s3_r    <= '0;
      tag_s3_r    <= '0;
    end else begin
      // loaded a stage early, when the bank has already switched, so the
      // multiplier starts from a register
      if (tag_s1_r.wstart) begin
        gain_copy_r <= i_act_gain;
      end
      ovr_s3_r <= ovr_s2_r;
      tag_s3_r <= tag_s2_r;
    end
  end

  // stage 4, gain add, round and saturate
  logic      [LANES-1:0][Z_W-1:0] z_nxt;
  logic      [LANES-1:0]          zsat_nxt;
  logic      [LANES-1:0][Z_W-1:0] z_s4_r;
  logic      [LANES-1:0]          zsat_s4_r;
  logic      [LANES-1:0]          ovr_s4_r;
  word_tag_t                      tag_s4_r;

  always_comb begin
    logic signed [Q_W-1:0] quot;
    for (int l = 0; l < LANES; l++) begin
      quot = Q_W'(((SUM_W'($signed(v_s3_r[l])) <<< GAIN_FRAC) + SUM_W'($signed(prod_s3_r[l])) +
                   (SUM_W'(1) <<< (SH - 1))) >>> SH);
      zsat_nxt[l] = 1'b0;
      z_nxt[l] = quot[Z_W-1:0];
      if (quot > Q_W'(Z_MAX)) begin
        zsat_nxt[l] = 1'b1;
        z_nxt[l] = Z_W'(Z_MAX);
      end else if (quot < Q_W'(Z_MIN)) begin
        zsat_nxt[l] = 1'b1;
        z_nxt[l] = Z_W'(Z_MIN);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    z_s4_r <= z_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zsat_s4_r <= '0;
      ovr_s4_r  <= '0;
      tag_s4_r  <= '0;
    end else begin
      zsat_s4_r <= tag_s3_r.valid ? zsat_nxt : '0;
      ovr_s4_r  <= ovr_s3_r;
      tag_s4_r  <= tag_s3_r;
    end
  end

  assign o_z      = z_s4_r;
  assign o_zsat   = zsat_s4_r;
  assign o_ovr    = ovr_s4_r;
  assign o_tag    = tag_s4_r;
  assign o_ovr_ch = ovr_ch_r;

`ifndef SYNTHESIS
  // bypass reference, x scaled to the z format
  logic [LANES-1:0][DATA_W-1:0] x_s2_r;
  logic [LANES-1:0][DATA_W-1:0] x_s3_r;
  logic [LANES-1:0][DATA_W-1:0] x_s4_r;
  logic [LANES-1:0][   Z_W-1:0] z_bypass;

  always_ff @(posedge i_clk) begin
    x_s2_r <= x_s1_r;
    x_s3_r <= x_s2_r;
    x_s4_r <= x_s3_r;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      z_bypass[l] = {x_s4_r[l], {(Z_W - DATA_W) {1'b0}}};
    end
  end

  a_bypass_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_s4_r.bypass |-> (z_s4_r == z_bypass) && (zsat_s4_r == '0));

  a_flags_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|ovr_s4_r) || (|zsat_s4_r) |-> tag_s4_r.valid);

  a_ovr_ch_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|ovr_ch_r) |-> tag_s1_r.valid);

  a_off_copy_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tag_s1_r.wstart |-> off_copy_r == i_act_off);

  a_gain_copy_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tag_s1_r.wstart |-> gain_copy_r == i_act_gain);

`endif

endmodule
