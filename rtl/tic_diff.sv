module tic_diff
  import tic_pkg::*;
  import tic_diff_coef_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int DIFF_TAPS = 15
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [ LANES-1:0][   Z_W-1:0] i_z,
    input  logic      [ LANES-1:0]             i_zsat,
    input  logic      [ LANES-1:0]             i_ovr,
    input  word_tag_t                          i_tag,
    input  logic      [NUM_CH-1:0][SKEW_W-1:0] i_act_skew,
    output logic      [ LANES-1:0][ OUT_W-1:0] o_data,
    output logic      [ LANES-1:0]             o_ovr,
    output word_tag_t                          o_tag,
    output logic      [NUM_CH-1:0]             o_sat_ch
);

  // stage numbers
  localparam int FIRST_STAGE = INGEST_STAGES + 1;
  localparam int LAST_STAGE = LATENCY;
  localparam int SKEW_STAGE = INGEST_STAGES + 5;
  localparam int SUB_STAGE = INGEST_STAGES + 6;
  localparam int SAT_STAGE = INGEST_STAGES + 7;

  // tap and operand widths
  localparam int HALF = (DIFF_TAPS - 1) / 2;
  localparam int E_W = Z_W + 1;
  localparam int CSD_DIGITS = H_FRAC + 2;
  localparam int SUM_W = sum_width();
  localparam int D_W = SUM_W - H_FRAC;
  localparam int P_W = SKEW_W + D_W;
  localparam int Y_SHIFT = SKEW_FRAC + Z_FRAC;
  localparam int T_W = ((Z_W + SKEW_FRAC > P_W) ? Z_W + SKEW_FRAC : P_W) + 1;
  localparam int Q_W = T_W - Y_SHIFT;
  localparam logic signed [Q_W-1:0] OUT_MAX = Q_W'(2 ** (OUT_W - 1) - 1);
  localparam logic signed [Q_W-1:0] OUT_MIN = Q_W'(-(2 ** (OUT_W - 1)));

  // carry-save tree shape
  localparam int FIELD_K = 0;
  localparam int FIELD_SHIFT = 1;
  localparam int FIELD_NEG = 2;
  localparam int TERMS = term_count();
  localparam int LEVELS = tree_levels();
  localparam int NODES = level_base(LEVELS) + 2;
  localparam logic [SUM_W-1:0] TREE_CONST = tree_constant();

  // non-adjacent form, digit in {-1, 0, 1}
  function automatic int csd_digit(input int value, input int position);
    int rest;
    int digit;
    rest  = value;
    digit = 0;
    for (int i = 0; i <= position; i++) begin
      digit = ((rest & 1) != 0) ? 2 - (rest & 3) : 0;
      rest  = (rest - digit) >>> 1;
    end
    return digit;
  endfunction

  function automatic int sum_width();
    longint magnitude;
    int     coef;
    int     width;
    magnitude = 0;
    for (int k = 1; k <= HALF; k++) begin
      coef = tic_diff_coef(DIFF_TAPS, k);
      magnitude += (coef < 0) ? -longint'(coef) : longint'(coef);
    end
    magnitude = magnitude * ((longint'(1) << (E_W - 1)) - 1) + (longint'(1) << (H_FRAC - 1));
    width = 1;
    while ((longint'(1) << (width - 1)) <= magnitude) width++;
    return width;
  endfunction

  function automatic int term_count();
    int count;
    count = 0;
    for (int k = 1; k <= HALF; k++) begin
      for (int j = 0; j < CSD_DIGITS; j++) begin
        if (csd_digit(tic_diff_coef(DIFF_TAPS, k), j) != 0) count++;
      end
    end
    return count;
  endfunction

  function automatic int term_field(input int index, input int field);
    int count;
    int digit;
    count = 0;
    for (int k = 1; k <= HALF; k++) begin
      for (int j = 0; j < CSD_DIGITS; j++) begin
        digit = csd_digit(tic_diff_coef(DIFF_TAPS, k), j);
        if (digit != 0) begin
          if (count == index) begin
            case (field)
              FIELD_K: return k;
              FIELD_SHIFT: return j;
              default: return (digit < 0) ? 1 : 0;
            endcase
          end
          count++;
        end
      end
    end
    return 0;
  endfunction

  // rows are biased to unsigned, the biases and the rounding half go in one constant row
  function automatic logic [SUM_W-1:0] tree_constant();
    longint total;
    total = longint'(1) << (H_FRAC - 1);
    for (int t = 0; t < TERMS; t++) begin
      total -= longint'(1) << (E_W - 1 + term_field(t, FIELD_SHIFT));
      if (term_field(t, FIELD_NEG) != 0) total += longint'(1) << term_field(t, FIELD_SHIFT);
    end
    return SUM_W'(total);
  endfunction

  function automatic int level_rows(input int level);
    int rows;
    rows = TERMS + 1;
    for (int i = 0; i < level; i++) rows = rows - rows / 3;
    return rows;
  endfunction

  function automatic int tree_levels();
    int rows;
    int levels;
    rows   = TERMS + 1;
    levels = 0;
    while (rows > 2) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  function automatic int level_base(input int level);
    int base;
    base = 0;
    for (int i = 0; i < level; i++) base += level_rows(i);
    return base;
  endfunction

  // elaboration checks
  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end
  if (DIFF_TAPS < DIFF_TAPS_MIN || DIFF_TAPS > DIFF_TAPS_MAX || DIFF_TAPS % 2 != 1)
  begin : g_bad_diff_taps
    $error("DIFF_TAPS must be odd, 7 to 23");
  end
  if (HALF >= LANES || HALF > MAX_HALF_TAPS) begin : g_bad_half
    $error("differentiator reaches past the neighbouring words");
  end

  // flags and tag
  word_tag_t                                     tag_r       [ FIRST_STAGE:LAST_STAGE];
  logic      [ LANES-1:0]                        ovr_r       [ FIRST_STAGE:LAST_STAGE];
  logic      [ LANES-1:0]                        zsat_r      [  FIRST_STAGE:SUB_STAGE];

  // datapath
  logic      [ LANES-1:0][   Z_W-1:0]            z_r         [FIRST_STAGE:SUB_STAGE-1];
  logic      [  HALF-1:0][   Z_W-1:0]            tail_r;
  logic      [ LANES-1:0][  HALF-1:0][  E_W-1:0] diff_nxt;
  logic      [ LANES-1:0][  HALF-1:0][  E_W-1:0] diff_r;
  logic      [ LANES-1:0][       1:0][SUM_W-1:0] row_nxt;
  logic      [ LANES-1:0][       1:0][SUM_W-1:0] row_r;
  logic      [ LANES-1:0][   D_W-1:0]            d_nxt;
  logic      [ LANES-1:0][   D_W-1:0]            d_r;
  logic                                          skew_load;
  logic                                          skew_bypass;
  logic      [NUM_CH-1:0][SKEW_W-1:0]            skew_nxt;
  logic      [NUM_CH-1:0][SKEW_W-1:0]            skew_r;
  logic      [NUM_CH-1:0][SKEW_W-1:0]            skew_use;
  logic      [ LANES-1:0][   P_W-1:0]            prod_nxt;
  logic      [ LANES-1:0][   P_W-1:0]            prod_r;
  logic      [ LANES-1:0][   Q_W-1:0]            q_nxt;
  logic      [ LANES-1:0][   Q_W-1:0]            q_r;
  logic      [ LANES-1:0][ OUT_W-1:0]            y_nxt;
  logic      [ LANES-1:0][ OUT_W-1:0]            y_r;
  logic      [ LANES-1:0]                        sat_nxt;
  logic      [ LANES-1:0]                        sat_r;
  logic      [ LANES-1:0][ OUT_W-1:0]            out_r;
  logic      [NUM_CH-1:0]                        sat_ch_nxt;
  logic      [NUM_CH-1:0]                        sat_ch_r;

  // tag and flag pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = FIRST_STAGE; s <= LAST_STAGE; s++) begin
        tag_r[s] <= '0;
        ovr_r[s] <= '0;
      end
    end else begin
      tag_r[FIRST_STAGE] <= i_tag;
      ovr_r[FIRST_STAGE] <= i_ovr & {LANES{i_tag.valid}};
      for (int s = FIRST_STAGE + 1; s <= LAST_STAGE; s++) begin
        tag_r[s] <= tag_r[s-1];
        ovr_r[s] <= ovr_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    zsat_r[FIRST_STAGE] <= i_zsat;
    for (int s = FIRST_STAGE + 1; s <= SUB_STAGE; s++) zsat_r[s] <= zsat_r[s-1];
  end

  // stage 5, lookahead word
  always_ff @(posedge i_clk) begin
    z_r[FIRST_STAGE] <= i_z;
    for (int s = FIRST_STAGE + 1; s < SUB_STAGE; s++) z_r[s] <= z_r[s-1];
    for (int j = 0; j < HALF; j++) tail_r[j] <= z_r[FIRST_STAGE][LANES-HALF+j];
  end

  // stage 6, pre-subtract
  for (genvar l = 0; l < LANES; l++) begin : g_lane_diff
    for (genvar k = 1; k <= HALF; k++) begin : g_tap
      logic [Z_W-1:0] ahead;
      logic [Z_W-1:0] behind;

      if (l + k < LANES) begin : g_ahead_word
        assign ahead = z_r[FIRST_STAGE][l+k];
      end else begin : g_ahead_next
        assign ahead = i_z[l+k-LANES];
      end

      if (l - k >= 0) begin : g_behind_word
        assign behind = z_r[FIRST_STAGE][l-k];
      end else begin : g_behind_prev
        assign behind = tail_r[l-k+HALF];
      end

      assign diff_nxt[l][k-1] = {ahead[Z_W-1], ahead} - {behind[Z_W-1], behind};
    end
  end

  always_ff @(posedge i_clk) begin
    diff_r <= diff_nxt;
  end

  // stage 7, carry-save tree of the canonical-signed-digit terms
  for (genvar l = 0; l < LANES; l++) begin : g_lane_tree
    logic [NODES-1:0][SUM_W-1:0] node;

    for (genvar t = 0; t < TERMS; t++) begin : g_term
      localparam int TAP = term_field(t, FIELD_K);
      localparam int SHIFT = term_field(t, FIELD_SHIFT);
      localparam bit NEG = term_field(t, FIELD_NEG) != 0;
      logic [E_W-1:0] biased;

      if (NEG) begin : g_minus
        assign biased = {diff_r[l][TAP-1][E_W-1], ~diff_r[l][TAP-1][E_W-2:0]};
      end else begin : g_plus
        assign biased = {~diff_r[l][TAP-1][E_W-1], diff_r[l][TAP-1][E_W-2:0]};
      end
      assign node[t] = SUM_W'({{SUM_W{1'b0}}, biased} << SHIFT);
    end

    assign node[TERMS] = TREE_CONST;

    for (genvar v = 0; v < LEVELS; v++) begin : g_level
      localparam int IN_BASE = level_base(v);
      localparam int IN_ROWS = level_rows(v);
      localparam int OUT_BASE = level_base(v + 1);
      localparam int GROUPS = IN_ROWS / 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_csa
        logic [SUM_W-1:0] a;
        logic [SUM_W-1:0] b;
        logic [SUM_W-1:0] c;

        assign a = node[IN_BASE+3*g];
        assign b = node[IN_BASE+3*g+1];
        assign c = node[IN_BASE+3*g+2];
        assign node[OUT_BASE+2*g] = a ^ b ^ c;
        assign node[OUT_BASE+2*g+1] = {
          (a[SUM_W-2:0] & b[SUM_W-2:0])
              | (a[SUM_W-2:0] & c[SUM_W-2:0])
              | (b[SUM_W-2:0] & c[SUM_W-2:0]),
          1'b0
        };
      end

      for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
        assign node[OUT_BASE+2*GROUPS+r-3*GROUPS] = node[IN_BASE+r];
      end
    end

    assign row_nxt[l][0] = node[NODES-2];
    assign row_nxt[l][1] = node[NODES-1];
  end

  always_ff @(posedge i_clk) begin
    row_r <= row_nxt;
  end

  // stage 8, carry-propagate add, round d
  for (genvar l = 0; l < LANES; l++) begin : g_lane_cpa
    assign d_nxt[l] = D_W'((row_r[l][0] + row_r[l][1]) >> H_FRAC);
  end

  always_ff @(posedge i_clk) begin
    d_r <= d_nxt;
  end

  // stage 9, skew copy and multiply
  assign skew_load   = tag_r[SKEW_STAGE-1].wstart;
  assign skew_bypass = tag_r[SKEW_STAGE-1].bypass;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_skew
    assign skew_nxt[c] = skew_load ? i_act_skew[c] : skew_r[c];
    assign skew_use[c] = skew_bypass ? '0 : skew_nxt[c];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skew_r <= '0;
    end else begin
      skew_r <= skew_nxt;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_mul
    assign prod_nxt[l] = P_W'($signed(skew_use[l%NUM_CH]) * $signed(d_r[l]));
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  // stage 10, subtract and round
  for (genvar l = 0; l < LANES; l++) begin : g_lane_sub
    logic signed [T_W-1:0] centre;
    logic signed [T_W-1:0] skew_term;
    logic signed [T_W-1:0] total;

    assign centre = T_W'($signed(z_r[SUB_STAGE-1][l])) <<< SKEW_FRAC;
    assign skew_term = T_W'($signed(prod_r[l]));
    assign total = centre - skew_term + T_W'(2 ** (Y_SHIFT - 1));
    assign q_nxt[l] = Q_W'(total >>> Y_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    q_r <= q_nxt;
  end

  // stage 11, saturate
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if ($signed(q_r[l]) > OUT_MAX) begin
        y_nxt[l]   = OUT_W'(OUT_MAX);
        sat_nxt[l] = 1'b1;
      end else if ($signed(q_r[l]) < OUT_MIN) begin
        y_nxt[l]   = OUT_W'(OUT_MIN);
        sat_nxt[l] = 1'b1;
      end else begin
        y_nxt[l]   = OUT_W'(q_r[l]);
        sat_nxt[l] = zsat_r[SUB_STAGE][l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    y_r   <= y_nxt;
    sat_r <= sat_nxt;
  end

  // stage 12, output register
  always_comb begin
    sat_ch_nxt = '0;
    for (int l = 0; l < LANES; l++) begin
      sat_ch_nxt[l%NUM_CH] |= sat_r[l] & tag_r[SAT_STAGE].valid;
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

  assign o_data   = out_r;
  assign o_ovr    = ovr_r[LAST_STAGE];
  assign o_tag    = tag_r[LAST_STAGE];
  assign o_sat_ch = sat_ch_r;

`ifndef SYNTHESIS
  logic      [       3:0]             since_reset_r;
  logic                               settled;
  logic                               started;
  word_tag_t                          tag_late;
  logic                               skew_held;
  logic                               skew_loaded;
  logic                               load_seen_r;
  logic      [NUM_CH-1:0][SKEW_W-1:0] act_seen_r;
  logic      [NUM_CH-1:0][SKEW_W-1:0] skew_seen_r;
  word_tag_t                          tag_seen_r    [1:DIFF_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != 4'(DIFF_STAGES)) begin
      since_reset_r <= since_reset_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    load_seen_r   <= skew_load;
    act_seen_r    <= i_act_skew;
    skew_seen_r   <= skew_r;
    tag_seen_r[1] <= i_tag;
    for (int s = 2; s <= DIFF_STAGES; s++) tag_seen_r[s] <= tag_seen_r[s-1];
  end

  assign settled = since_reset_r == 4'(DIFF_STAGES);
  assign started = since_reset_r != '0;
  assign tag_late = tag_seen_r[DIFF_STAGES];
  assign skew_held = skew_r == skew_seen_r;
  assign skew_loaded = skew_r == act_seen_r;

  a_tag_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |-> o_tag == tag_late)
  else $error("tag does not leave exactly %0d cycles after it entered", DIFF_STAGES);

  a_tag_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started |-> o_tag == '0 && !(|o_sat_ch))
  else $error("tag or saturation flags not cleared by reset");

  a_skew_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started && !load_seen_r |-> skew_held)
  else $error("skew copy changed without a window-start word at the skew stage");

  a_skew_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started && load_seen_r |-> skew_loaded)
  else $error("skew copy not loaded at the window-start word");

  a_sat_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat_ch != '0 |-> o_tag.valid)
  else $error("channel saturation flagged on an invalid word");

  a_ovr_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ovr != '0 |-> o_tag.valid)
  else $error("overrange flagged on an invalid word");
`endif

endmodule
