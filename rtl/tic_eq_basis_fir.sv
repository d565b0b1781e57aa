module tic_eq_basis_fir
  import tic_eq_pkg::*;
  import tic_eq_basis_pkg::*;
#(
    parameter int EQ_SHAPES = 3,
    parameter int BASIS_TAPS = 15,
    parameter int ORDER = 1,
    localparam int HALF = (BASIS_TAPS - 1) / 2,
    localparam int E_W = X_W + 1
) (
    input  logic                     i_clk,
    input  logic [ X_W-1:0]          i_centre,
    input  logic [HALF-1:0][E_W-1:0] i_sum,
    input  logic [HALF-1:0][E_W-1:0] i_diff,
    output logic [ B_W-1:0]          o_b
);

  // operands: the centre, the K sums, then the K differences
  localparam int SOURCES = 2 * HALF + 1;
  localparam int SHIFT_OUT = EQ_H_FRAC - B_FRAC;
  localparam int CSD_DIGITS = EQ_H_FRAC + 2;

  // term fields: operand, shift, negation
  localparam int INFO_W = 16;
  localparam int SOURCE_LSB = 0;
  localparam int SHIFT_LSB = 8;
  localparam int NEG_BIT = 13;

  localparam logic [SOURCES-1:0][31:0] COEF = coef_table();
  localparam logic [SOURCES-1:0][CSD_DIGITS-1:0][1:0] DIGITS = digit_table();
  localparam int SUM_W = sum_width();
  localparam int TERMS = term_count();
  localparam logic [TERMS-1:0][INFO_W-1:0] TERM_INFO = term_table();
  localparam int LEVELS = tree_levels();
  localparam int NODES = level_base(LEVELS) + 2;
  localparam logic [SUM_W-1:0] TREE_CONST = tree_constant();

  // the tables are built once, so that elaboration does not walk the package per term
  function automatic logic [SOURCES-1:0][31:0] coef_table();
    logic [SOURCES-1:0][31:0] table_out;
    table_out[0] = 32'(tic_eq_basis_even(BASIS_TAPS, EQ_SHAPES, ORDER, 0));
    for (int k = 1; k <= HALF; k++) begin
      table_out[k]      = 32'(tic_eq_basis_even(BASIS_TAPS, EQ_SHAPES, ORDER, k));
      table_out[HALF+k] = 32'(tic_eq_basis_odd(BASIS_TAPS, EQ_SHAPES, ORDER, k));
    end
    return table_out;
  endfunction

  // non-adjacent form, 01 for +1 and 11 for -1
  function automatic logic [SOURCES-1:0][CSD_DIGITS-1:0][1:0] digit_table();
    logic [SOURCES-1:0][CSD_DIGITS-1:0][1:0] table_out;
    int rest;
    int digit;
    for (int source = 0; source < SOURCES; source++) begin
      rest = $signed(COEF[source]);
      for (int j = 0; j < CSD_DIGITS; j++) begin
        digit = ((rest & 1) != 0) ? 2 - (rest & 3) : 0;
        rest = (rest - digit) >>> 1;
        table_out[source][j] = (digit > 0) ? 2'b01 : (digit < 0) ? 2'b11 : 2'b00;
      end
    end
    return table_out;
  endfunction

  // |x| <= 2^15 and |s_k|, |d_k| <= 2^16, plus the rounding half
  function automatic int sum_width();
    longint magnitude;
    int     coef;
    int     width;
    magnitude = longint'(1) << (SHIFT_OUT - 1);
    for (int source = 0; source < SOURCES; source++) begin
      coef = $signed(COEF[source]);
      if (coef < 0) coef = -coef;
      magnitude += longint'(coef) << ((source == 0) ? X_W - 1 : X_W);
    end
    width = 1;
    while ((longint'(1) << (width - 1)) <= magnitude) width++;
    return width;
  endfunction

  function automatic int term_count();
    int count;
    count = 0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int j = 0; j < CSD_DIGITS; j++) begin
        if (DIGITS[source][j][0]) count++;
      end
    end
    return count;
  endfunction

  function automatic logic [TERMS-1:0][INFO_W-1:0] term_table();
    logic [TERMS-1:0][INFO_W-1:0] table_out;
    int count;
    table_out = '0;
    count = 0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int j = 0; j < CSD_DIGITS; j++) begin
        if (DIGITS[source][j][0]) begin
          table_out[count][SOURCE_LSB+:8] = 8'(source);
          table_out[count][SHIFT_LSB+:5] = 5'(j);
          table_out[count][NEG_BIT] = DIGITS[source][j][1];
          count++;
        end
      end
    end
    return table_out;
  endfunction

  // rows are biased to unsigned, the biases and the rounding half go in one constant row
  function automatic logic [SUM_W-1:0] tree_constant();
    longint total;
    int     shift;
    total = longint'(1) << (SHIFT_OUT - 1);
    for (int t = 0; t < TERMS; t++) begin
      shift = int'(TERM_INFO[t][SHIFT_LSB+:5]);
      total -= longint'(1) << (E_W - 1 + shift);
      if (TERM_INFO[t][NEG_BIT]) total += longint'(1) << shift;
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

  if (SUM_W <= SHIFT_OUT) begin : g_bad_sum_w
    $error("basis sum narrower than its rounding shift");
  end

  logic        [SOURCES-1:0][  E_W-1:0] operand;
  logic        [  NODES-1:0][SUM_W-1:0] node;
  logic        [        1:0][SUM_W-1:0] row_nxt;
  logic        [        1:0][SUM_W-1:0] row_r;
  logic signed [  SUM_W-1:0]            total;
  logic        [    B_W-1:0]            b_nxt;
  logic        [    B_W-1:0]            b_r;

  // operands
  assign operand[0] = {i_centre[X_W-1], i_centre};
  for (genvar k = 1; k <= HALF; k++) begin : g_operand
    assign operand[k]      = i_sum[k-1];
    assign operand[HALF+k] = i_diff[k-1];
  end

  // stage 4, carry-save tree of the canonical-signed-digit terms
  for (genvar t = 0; t < TERMS; t++) begin : g_term
    localparam int SOURCE = int'(TERM_INFO[t][SOURCE_LSB+:8]);
    localparam int SHIFT = int'(TERM_INFO[t][SHIFT_LSB+:5]);
    localparam bit NEG = TERM_INFO[t][NEG_BIT];
    logic [E_W-1:0] biased;

    if (NEG) begin : g_minus
      assign biased = {operand[SOURCE][E_W-1], ~operand[SOURCE][E_W-2:0]};
    end else begin : g_plus
      assign biased = {~operand[SOURCE][E_W-1], operand[SOURCE][E_W-2:0]};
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

  assign row_nxt[0] = node[NODES-2];
  assign row_nxt[1] = node[NODES-1];

  always_ff @(posedge i_clk) begin
    row_r <= row_nxt;
  end

  // stage 5, carry-propagate add, b from the upper bits
  assign total = $signed(row_r[0] + row_r[1]);
  assign b_nxt = B_W'(total >>> SHIFT_OUT);

  always_ff @(posedge i_clk) begin
    b_r <= b_nxt;
  end

  assign o_b = b_r;

endmodule
