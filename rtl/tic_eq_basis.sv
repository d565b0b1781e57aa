module tic_eq_basis
  import tic_eq_pkg::*;
  import tic_eq_basis_pkg::*;
#(
    parameter int EQ_SHAPES  = 3,
    parameter int BASIS_TAPS = 15
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_valid,
    input  logic [EQ_LANES-1:0][     X_W-1:0]          i_x,
    input  logic [EQ_LANES-1:0]                        i_ovr,
    input  logic                                       i_bypass,
    output logic                                       o_valid,
    output logic [EQ_LANES-1:0][     X_W-1:0]          o_x,
    output logic [EQ_LANES-1:0][MAX_SHAPES:0][B_W-1:0] o_b,
    output logic [EQ_LANES-1:0]                        o_ovr,
    output logic                                       o_bypass
);

  localparam int HALF = (BASIS_TAPS - 1) / 2;
  localparam int FILTERS = EQ_SHAPES + 1;
  localparam int E_W = X_W + 1;
  localparam int STAGES = EQ_BASIS_STAGES;

  // elaboration checks
  if (!(EQ_SHAPES == 2 || EQ_SHAPES == 3)) begin : g_bad_eq_shapes
    $error("EQ_SHAPES must be 2 or 3");
  end
  if (BASIS_TAPS < EQ_TAPS_MIN || BASIS_TAPS > EQ_TAPS_MAX || BASIS_TAPS % 2 != 1)
  begin : g_bad_basis_taps
    $error("BASIS_TAPS must be odd, 7 to 23");
  end
  if (HALF >= EQ_LANES || HALF > EQ_HALF_MAX) begin : g_bad_half
    $error("basis filters reach past the neighbouring words");
  end
  if (STAGES != 4) begin : g_bad_stages
    $error("basis pipeline is built for four stages");
  end

  // flags
  logic                                       valid_r  [       1:STAGES];
  logic [EQ_LANES-1:0]                        ovr_r    [       1:STAGES];
  logic                                       bypass_r [       1:STAGES];

  // datapath
  logic [EQ_LANES-1:0][     X_W-1:0]          word_r;
  logic [    HALF-1:0][     X_W-1:0]          tail_r;
  logic [EQ_LANES-1:0][    HALF-1:0][E_W-1:0] sum_nxt;
  logic [EQ_LANES-1:0][    HALF-1:0][E_W-1:0] diff_nxt;
  logic [EQ_LANES-1:0][    HALF-1:0][E_W-1:0] sum_r;
  logic [EQ_LANES-1:0][    HALF-1:0][E_W-1:0] diff_r;
  logic [EQ_LANES-1:0][     X_W-1:0]          centre_r;
  logic [EQ_LANES-1:0][     X_W-1:0]          x_late_r [STAGES-1:STAGES];
  logic [EQ_LANES-1:0][MAX_SHAPES:0][B_W-1:0] b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= STAGES; s++) begin
        valid_r[s]  <= 1'b0;
        ovr_r[s]    <= '0;
        bypass_r[s] <= 1'b0;
      end
    end else begin
      valid_r[1]  <= i_valid;
      ovr_r[1]    <= i_ovr & {EQ_LANES{i_valid}};
      bypass_r[1] <= i_bypass;
      for (int s = 2; s <= STAGES; s++) begin
        valid_r[s]  <= valid_r[s-1];
        ovr_r[s]    <= ovr_r[s-1];
        bypass_r[s] <= bypass_r[s-1];
      end
    end
  end

  // stage 2, lookahead word
  always_ff @(posedge i_clk) begin
    word_r <= i_x;
    for (int j = 0; j < HALF; j++) tail_r[j] <= word_r[EQ_LANES-HALF+j];
  end

  // stage 3, neighbour sums and differences shared by every filter
  for (genvar l = 0; l < EQ_LANES; l++) begin : g_lane_pre
    for (genvar k = 1; k <= HALF; k++) begin : g_tap
      logic [X_W-1:0] ahead;
      logic [X_W-1:0] behind;

      if (l + k < EQ_LANES) begin : g_ahead_word
        assign ahead = word_r[l+k];
      end else begin : g_ahead_next
        assign ahead = i_x[l+k-EQ_LANES];
      end

      if (l - k >= 0) begin : g_behind_word
        assign behind = word_r[l-k];
      end else begin : g_behind_prev
        assign behind = tail_r[l-k+HALF];
      end

      assign sum_nxt[l][k-1]  = {ahead[X_W-1], ahead} + {behind[X_W-1], behind};
      assign diff_nxt[l][k-1] = {ahead[X_W-1], ahead} - {behind[X_W-1], behind};
    end
  end

  always_ff @(posedge i_clk) begin
    centre_r <= word_r;
    sum_r    <= sum_nxt;
    diff_r   <= diff_nxt;
  end

  // stages 4 and 5, one tree and one add per lane and filter
  for (genvar l = 0; l < EQ_LANES; l++) begin : g_lane_fir
    for (genvar p = 1; p <= MAX_SHAPES + 1; p++) begin : g_filter
      if (p <= FILTERS) begin : g_used
        tic_eq_basis_fir #(
            .EQ_SHAPES (EQ_SHAPES),
            .BASIS_TAPS(BASIS_TAPS),
            .ORDER     (p)
        ) u_fir (
            .i_clk   (i_clk),
            .i_centre(centre_r[l]),
            .i_sum   (sum_r[l]),
            .i_diff  (diff_r[l]),
            .o_b     (b[l][p-1])
        );
      end else begin : g_unused
        assign b[l][p-1] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    x_late_r[STAGES-1] <= centre_r;
    x_late_r[STAGES]   <= x_late_r[STAGES-1];
  end

  assign o_valid  = valid_r[STAGES];
  assign o_x      = x_late_r[STAGES];
  assign o_b      = b;
  assign o_ovr    = ovr_r[STAGES];
  assign o_bypass = bypass_r[STAGES];

`ifndef SYNTHESIS
  // largest |b_p| for |x| <= 2^15, element p - 1
  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic logic [MAX_SHAPES:0][31:0] bound_table();
    logic [MAX_SHAPES:0][31:0] table_out;
    longint total;
    longint even;
    longint odd;
    table_out = '0;
    for (int p = 1; p <= FILTERS; p++) begin
      total = 0;
      for (int k = 0; k <= HALF; k++) begin
        even = longint'(tic_eq_basis_even(BASIS_TAPS, EQ_SHAPES, p, k));
        odd  = longint'(tic_eq_basis_odd(BASIS_TAPS, EQ_SHAPES, p, k));
        if (k == 0) begin
          total += magnitude(even);
        end else begin
          total += magnitude(even + odd) + magnitude(even - odd);
        end
      end
      total = total << (X_W - 1);
      total = (total + (longint'(1) << (EQ_H_FRAC - B_FRAC - 1))) >>> (EQ_H_FRAC - B_FRAC);
      table_out[p-1] = 32'(total);
    end
    return table_out;
  endfunction

  localparam logic [MAX_SHAPES:0][31:0] B_BOUND = bound_table();

  logic [         2:0]          since_reset_r;
  logic                         settled;
  logic                         started;
  logic                         valid_seen_r  [1:STAGES];
  logic [EQ_LANES-1:0]          ovr_seen_r    [1:STAGES];
  logic                         bypass_seen_r [1:STAGES];
  logic [EQ_LANES-1:0][X_W-1:0] x_seen_r      [1:STAGES];
  logic                         b_in_bound;
  logic                         b_unused_zero;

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
    x_seen_r[1]      <= i_x;
    for (int s = 2; s <= STAGES; s++) begin
      valid_seen_r[s]  <= valid_seen_r[s-1];
      ovr_seen_r[s]    <= ovr_seen_r[s-1];
      bypass_seen_r[s] <= bypass_seen_r[s-1];
      x_seen_r[s]      <= x_seen_r[s-1];
    end
  end

  always_comb begin
    int value;
    b_in_bound = 1'b1;
    b_unused_zero = 1'b1;
    for (int l = 0; l < EQ_LANES; l++) begin
      for (int p = 1; p <= MAX_SHAPES + 1; p++) begin
        value = int'($signed(b[l][p-1]));
        if (p <= FILTERS) begin
          if (value > int'(B_BOUND[p-1]) || value < -int'(B_BOUND[p-1])) b_in_bound = 1'b0;
        end else if (value != 0) begin
          b_unused_zero = 1'b0;
        end
      end
    end
  end

  assign settled = since_reset_r == 3'(STAGES);
  assign started = since_reset_r != '0;

  a_flags_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |->
      o_valid == valid_seen_r[STAGES]
      && o_ovr == (ovr_seen_r[STAGES] & {EQ_LANES{valid_seen_r[STAGES]}})
      && o_bypass == bypass_seen_r[STAGES])
  else $error("flags do not leave exactly %0d cycles after they entered", STAGES);

  a_flags_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started |->
      !o_valid && o_ovr == '0 && !o_bypass)
  else $error("flags not cleared by reset");

  a_x_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |-> o_x == x_seen_r[STAGES])
  else $error("x does not leave exactly %0d cycles after it entered", STAGES);

  a_ovr_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ovr != '0 |-> o_valid)
  else $error("overrange flagged on an invalid word");

  a_b_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |-> b_in_bound)
  else $error("basis output beyond its bound");

  a_b_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_unused_zero)
  else $error("basis output above P is not zero");
`endif

endmodule
