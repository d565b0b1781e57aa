module tic_eq_apply
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int EQ_SHAPES = 3
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic [EQ_LANES-1:0][       X_W-1:0]             i_x,
    input  logic [EQ_LANES-1:0][  MAX_SHAPES:0][   B_W-1:0] i_b,
    input  logic [EQ_LANES-1:0]                             i_ovr,
    input  logic                                            i_bypass,
    input  logic [  NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] i_coef,
    input  logic [  SWAP_W-1:0]                             i_set,
    output logic                                            o_valid,
    output logic [EQ_LANES-1:0][  EQ_OUT_W-1:0]             o_data,
    output logic [EQ_LANES-1:0]                             o_ovr,
    output logic [  SWAP_W-1:0]                             o_set,
    output logic                                            o_bypass,
    output logic [  NUM_CH-1:0]                             o_sat_ch
);

  localparam int STAGES = EQ_APPLY_STAGES;
  localparam int ORDERS = eq_orders(EQ_SHAPES);

  // stage numbers within the unit
  localparam int SUM_STAGE = 3;
  localparam int SAT_STAGE = 4;

  // operand and product widths
  localparam int LO_W = B_W / 2;
  localparam int HI_W = B_W - LO_W;
  localparam int PART_LO_W = COEF_W + LO_W + 1;
  localparam int PART_HI_W = COEF_W + HI_W;
  localparam int P_W = COEF_W + B_W;
  localparam int Y_SHIFT = COEF_FRAC + B_FRAC;
  localparam int T_W = P_W + 3;
  localparam int Q_W = T_W - Y_SHIFT;
  localparam logic signed [Q_W-1:0] OUT_MAX = Q_W'(2 ** (EQ_OUT_W - 1) - 1);
  localparam logic signed [Q_W-1:0] OUT_MIN = Q_W'(-(2 ** (EQ_OUT_W - 1)));

  // elaboration checks
  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end
  if (!(EQ_SHAPES == 2 || EQ_SHAPES == 3)) begin : g_bad_eq_shapes
    $error("EQ_SHAPES must be 2 or 3");
  end
  if (STAGES != 5) begin : g_bad_stages
    $error("apply pipeline is built for five stages");
  end

  // flags
  logic                                             valid_r     [     1:STAGES];
  logic [EQ_LANES-1:0]                              ovr_r       [     1:STAGES];
  logic                                             bypass_r    [     1:STAGES];
  logic [  SWAP_W-1:0]                              set_r       [     1:STAGES];

  // datapath
  logic [EQ_LANES-1:0][     X_W-1:0]                x_r         [1:SUM_STAGE-1];
  logic [EQ_LANES-1:0][  ORDERS-1:0][   COEF_W-1:0] coef_use;
  logic [EQ_LANES-1:0][  ORDERS-1:0][      B_W-1:0] operand;
  logic [EQ_LANES-1:0][  ORDERS-1:0][PART_LO_W-1:0] part_lo_nxt;
  logic [EQ_LANES-1:0][  ORDERS-1:0][PART_HI_W-1:0] part_hi_nxt;
  logic [EQ_LANES-1:0][  ORDERS-1:0][PART_LO_W-1:0] part_lo_r;
  logic [EQ_LANES-1:0][  ORDERS-1:0][PART_HI_W-1:0] part_hi_r;
  logic [EQ_LANES-1:0][  ORDERS-1:0][      P_W-1:0] prod_nxt;
  logic [EQ_LANES-1:0][  ORDERS-1:0][      P_W-1:0] prod_r;
  logic [EQ_LANES-1:0][     Q_W-1:0]                q_nxt;
  logic [EQ_LANES-1:0][     Q_W-1:0]                q_r;
  logic [EQ_LANES-1:0][EQ_OUT_W-1:0]                y_nxt;
  logic [EQ_LANES-1:0][EQ_OUT_W-1:0]                y_r;
  logic [EQ_LANES-1:0]                              sat_nxt;
  logic [EQ_LANES-1:0]                              sat_r;
  logic [EQ_LANES-1:0][EQ_OUT_W-1:0]                out_r;
  logic [  NUM_CH-1:0]                              sat_ch_nxt;
  logic [  NUM_CH-1:0]                              sat_ch_r;

  // orders above P are not used by this build
  if (ORDERS < MAX_ORDERS) begin : g_unused_orders
    localparam int SPARE = MAX_ORDERS - ORDERS;
    logic [  NUM_CH-1:0][SPARE-1:0][COEF_W-1:0] spare_coef;
    logic [EQ_LANES-1:0][SPARE-1:0][   B_W-1:0] spare_b;
    logic                                       unused_spare;

    for (genvar c = 0; c < NUM_CH; c++) begin : g_coef
      assign spare_coef[c] = i_coef[c][MAX_ORDERS-1:ORDERS];
    end
    for (genvar l = 0; l < EQ_LANES; l++) begin : g_basis
      assign spare_b[l] = i_b[l][MAX_SHAPES:ORDERS-1];
    end
    assign unused_spare = ^{spare_coef, spare_b};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= STAGES; s++) begin
        valid_r[s]  <= 1'b0;
        ovr_r[s]    <= '0;
        bypass_r[s] <= 1'b0;
        set_r[s]    <= '0;
      end
    end else begin
      valid_r[1]  <= i_valid;
      ovr_r[1]    <= i_ovr & {EQ_LANES{i_valid}};
      bypass_r[1] <= i_bypass;
      set_r[1]    <= i_set;
      for (int s = 2; s <= STAGES; s++) begin
        valid_r[s]  <= valid_r[s-1];
        ovr_r[s]    <= ovr_r[s-1];
        bypass_r[s] <= bypass_r[s-1];
        set_r[s]    <= set_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    x_r[1] <= i_x;
    for (int s = 2; s < SUM_STAGE; s++) x_r[s] <= x_r[s-1];
  end

  // stage 6, bank read and partial products
  // i_coef and i_set are read in this stage only, so that every word sees exactly one set
  for (genvar l = 0; l < EQ_LANES; l++) begin : g_lane_mul
    for (genvar p = 0; p < ORDERS; p++) begin : g_order
      logic signed [COEF_W-1:0] coef;
      logic        [  LO_W-1:0] low;
      logic signed [  HI_W-1:0] high;

      assign coef_use[l][p] = i_bypass ? '0 : i_coef[l%NUM_CH][p];

      if (p == 0) begin : g_centre
        assign operand[l][p] = B_W'($signed(i_x[l])) <<< B_FRAC;
      end else begin : g_basis
        assign operand[l][p] = i_b[l][p-1];
      end

      assign coef = $signed(coef_use[l][p]);
      assign low = operand[l][p][LO_W-1:0];
      assign high = $signed(operand[l][p][B_W-1:LO_W]);
      assign part_lo_nxt[l][p] = PART_LO_W'(coef * $signed({1'b0, low}));
      assign part_hi_nxt[l][p] = PART_HI_W'(coef * high);
    end
  end

  always_ff @(posedge i_clk) begin
    part_lo_r <= part_lo_nxt;
    part_hi_r <= part_hi_nxt;
  end

  // stage 7, products
  for (genvar l = 0; l < EQ_LANES; l++) begin : g_lane_prod
    for (genvar p = 0; p < ORDERS; p++) begin : g_order
      logic signed [P_W-1:0] upper;
      logic signed [P_W-1:0] lower;

      assign upper = P_W'($signed(part_hi_r[l][p])) <<< LO_W;
      assign lower = P_W'($signed(part_lo_r[l][p]));
      assign prod_nxt[l][p] = upper + lower;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  // stage 8, sum and round
  for (genvar l = 0; l < EQ_LANES; l++) begin : g_lane_sum
    logic signed [T_W-1:0] centre;
    logic signed [T_W-1:0] total;

    assign centre = (T_W'($signed(x_r[SUM_STAGE-1][l])) <<< Y_SHIFT) | T_W'(2 ** (Y_SHIFT - 1));

    always_comb begin
      total = centre;
      for (int p = 0; p < ORDERS; p++) total -= T_W'($signed(prod_r[l][p]));
    end

    assign q_nxt[l] = Q_W'(total >>> Y_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    q_r <= q_nxt;
  end

  // stage 9, saturate
  always_comb begin
    for (int l = 0; l < EQ_LANES; l++) begin
      if ($signed(q_r[l]) > OUT_MAX) begin
        y_nxt[l]   = EQ_OUT_W'(OUT_MAX);
        sat_nxt[l] = 1'b1;
      end else if ($signed(q_r[l]) < OUT_MIN) begin
        y_nxt[l]   = EQ_OUT_W'(OUT_MIN);
        sat_nxt[l] = 1'b1;
      end else begin
        y_nxt[l]   = EQ_OUT_W'(q_r[l]);
        sat_nxt[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    y_r   <= y_nxt;
    sat_r <= sat_nxt;
  end

  // stage 10, output register
  always_comb begin
    sat_ch_nxt = '0;
    for (int l = 0; l < EQ_LANES; l++) begin
      sat_ch_nxt[l%NUM_CH] |= sat_r[l] & valid_r[SAT_STAGE];
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= y_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_ch_r <= '0;
    end else begin
      sat_ch_r <= sat_ch_nxt;
    end
  end

  assign o_valid  = valid_r[STAGES];
  assign o_data   = out_r;
  assign o_ovr    = ovr_r[STAGES];
  assign o_set    = set_r[STAGES];
  assign o_bypass = bypass_r[STAGES];
  assign o_sat_ch = sat_ch_r;

`ifndef SYNTHESIS
  logic [         2:0]          since_reset_r;
  logic                         settled;
  logic                         started;
  logic                         valid_seen_r  [1:STAGES];
  logic [EQ_LANES-1:0]          ovr_seen_r    [1:STAGES];
  logic                         bypass_seen_r [1:STAGES];
  logic [  SWAP_W-1:0]          set_seen_r    [1:STAGES];
  logic [EQ_LANES-1:0][X_W-1:0] x_seen_r      [1:STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != 3'(STAGES)) begin
      since_reset_r <= since_reset_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    valid_seen_r[1]  <= i_valid;
    ovr_seen_r[1]    <= i_ovr;
    bypass_seen_r[1] <= i_bypass;
    set_seen_r[1]    <= i_set;
    x_seen_r[1]      <= i_x;
    for (int s = 2; s <= STAGES; s++) begin
      valid_seen_r[s]  <= valid_seen_r[s-1];
      ovr_seen_r[s]    <= ovr_seen_r[s-1];
      bypass_seen_r[s] <= bypass_seen_r[s-1];
      set_seen_r[s]    <= set_seen_r[s-1];
      x_seen_r[s]      <= x_seen_r[s-1];
    end
  end

  assign settled = since_reset_r == 3'(STAGES);
  assign started = since_reset_r != '0;

  a_flags_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |->
      o_valid == valid_seen_r[STAGES]
      && o_ovr == (ovr_seen_r[STAGES] & {EQ_LANES{valid_seen_r[STAGES]}})
      && o_bypass == bypass_seen_r[STAGES] && o_set == set_seen_r[STAGES])
  else $error("flags or set do not leave exactly %0d cycles after they entered", STAGES);

  a_flags_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started |->
      !o_valid && o_ovr == '0 && !o_bypass && o_set == '0 && o_sat_ch == '0)
  else $error("flags, set or saturation flags not cleared by reset");

  a_bypass_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && o_bypass |->
      o_data == x_seen_r[STAGES] && o_sat_ch == '0)
  else $error("bypass word not passed unchanged");

  a_ovr_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ovr != '0 |-> o_valid)
  else $error("overrange flagged on an invalid word");

  a_sat_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat_ch != '0 |-> o_valid)
  else $error("channel saturation flagged on an invalid word");
`endif

endmodule
