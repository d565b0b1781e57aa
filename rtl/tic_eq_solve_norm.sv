module tic_eq_solve_norm
  import tic_eq_pkg::*;
#(
    parameter  int EQ_SHAPES = 3,
    parameter  int EXP_W     = 8,
    localparam int ORDERS    = EQ_SHAPES + 2,
    localparam int ORD_W     = 3,
    localparam int W         = EQ_SOLVE_W
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_start,
    input  logic        [MAX_ORDERS-1:0]            i_order_en,
    input  logic        [           4:0]            i_ridge,
    output logic                                    o_rd_en,
    output logic        [  EQ_SEL_W-1:0]            o_rd_sel,
    input  logic        [  EQ_SUM_W-1:0]            i_rd_data,
    output logic                                    o_wr_en,
    output logic                                    o_wr_vec,
    output logic        [     ORD_W-1:0]            o_wr_row,
    output logic        [     ORD_W-1:0]            o_wr_col,
    output logic                                    o_wr_im,
    output logic signed [         W-1:0]            o_wr_value,
    output logic signed [    ORDERS-1:0][EXP_W-1:0] o_s_exp,
    output logic signed [     EXP_W-1:0]            o_nu,
    output logic                                    o_held,
    output logic                                    o_busy,
    output logic                                    o_done
);

  localparam int F = EQ_SOLVE_FRAC;
  localparam int SELS = eq_sels(EQ_SHAPES);
  localparam int U_SELS = 2 * ORDERS;
  localparam int OI_W = $clog2(ORDERS);
  localparam int PRE_W = W + 2;
  localparam int LEAD_W = 6;
  localparam int CNT_W = 7;
  localparam int LOAD_PIPE = 3;
  localparam int EXP_LAST = 2;

  // shifts outside this range give the same result as the bound
  localparam int T_MIN = -64;
  localparam int T_MAX = 64;
  localparam int WIDE_W = EQ_SUM_W + 1 - T_MIN + 1;

  typedef logic signed [W-1:0] val_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  localparam exp_t EXP_NONE = {1'b1, {(EXP_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCAN,
    ST_EXP,
    ST_LOAD
  } state_e;

  function automatic logic [LEAD_W-1:0] lead_one(input logic [EQ_SUM_W-1:0] value);
    logic [LEAD_W-1:0] pos;
    pos = '0;
    for (int i = 0; i < EQ_SUM_W; i++) begin
      if (value[i]) begin
        pos = LEAD_W'(i);
      end
    end
    return pos;
  endfunction

  function automatic logic [EQ_SUM_W-1:0] magnitude(input logic signed [EQ_SUM_W-1:0] value);
    return value[EQ_SUM_W-1] ? -value : value;
  endfunction

  function automatic val_t negate_sat(input val_t value);
    if (value == {1'b1, {(W - 1) {1'b0}}}) begin
      return {1'b0, {(W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // sel of a sum: U_p, or S_pq with p <= q
  function automatic logic is_u(input logic [EQ_SEL_W-1:0] sel);
    return 32'(sel) < U_SELS;
  endfunction

  function automatic logic [2*ORD_W-1:0] s_entry(input logic [EQ_SEL_W-1:0] sel);
    logic [2*ORD_W-1:0] pq;
    int index;
    pq    = '0;
    index = U_SELS;
    for (int p = 0; p < ORDERS; p++) begin
      for (int q = p; q < ORDERS; q++) begin
        if (32'(sel) >> 1 == index >> 1) begin
          pq = {ORD_W'(p), ORD_W'(q)};
        end
        index += 2;
      end
    end
    return pq;
  endfunction

  state_e                       state_r;
  logic        [     CNT_W-1:0] count_r;
  logic        [MAX_ORDERS-1:0] order_en_r;
  logic        [           4:0] ridge_r;

  // scan
  logic                         rd_valid_r;
  logic        [  EQ_SEL_W-1:0] rd_sel_r;
  logic        [   2*ORD_W-1:0] rd_pq;
  logic        [    ORDERS-1:0] diag_pos_r;
  logic        [  EQ_SUM_W-1:0] diag_val_r   [   ORDERS];
  logic        [  EQ_SUM_W-1:0] u_or_r       [   ORDERS];

  // exponents
  exp_t                         s_exp_r      [   ORDERS];
  exp_t                         u_exp_r      [   ORDERS];
  logic        [    ORDERS-1:0] u_any_r;
  exp_t                         nu_r;
  exp_t                         m_exp_r      [   ORDERS];
  exp_t                         m_level1     [        8];
  exp_t                         m_level2     [        4];
  exp_t                         m_level3     [        2];
  exp_t                         nu_best;
  logic                         held_r;

  // load pipeline
  exp_t                         shift;
  exp_t                         shift_r;
  logic        [ LOAD_PIPE-1:0] ld_valid_r;
  logic        [  EQ_SEL_W-1:0] ld_sel_r     [LOAD_PIPE];
  logic signed [    WIDE_W-1:0] wide;
  logic signed [    WIDE_W-1:0] shifted;
  logic signed [     PRE_W-1:0] pre_r;
  logic signed [     PRE_W-1:0] half_up;
  val_t                         norm_r;
  val_t                         ridge_half_r;
  val_t                         value_r;
  logic        [   2*ORD_W-1:0] ld_pq;
  logic        [     ORD_W-1:0] ld_p;
  logic        [     ORD_W-1:0] ld_q;
  logic        [  EQ_SEL_W-1:0] ld_sel;

  // sequence, a scan of every sum, two cycles of exponents, then a load of every sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      count_r <= '0;
    end else begin
      count_r <= count_r + 1'b1;
      case (state_r)
        ST_IDLE: begin
          count_r <= '0;
          if (i_start) begin
            state_r <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (count_r == CNT_W'(SELS)) begin
            state_r <= ST_EXP;
            count_r <= '0;
          end
        end
        ST_EXP: begin
          if (count_r == CNT_W'(EXP_LAST)) begin
            state_r <= ST_LOAD;
            count_r <= '0;
          end
        end
        ST_LOAD: begin
          if (o_done) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      order_en_r <= i_order_en;
      ridge_r    <= i_ridge;
    end
  end

  // reads
  assign o_rd_en  = (state_r == ST_SCAN || state_r == ST_LOAD) && count_r < CNT_W'(SELS);
  assign o_rd_sel = EQ_SEL_W'(count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= o_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_sel_r <= o_rd_sel;
    shift_r  <= shift;
  end

  // scan of the diagonal entries and the or of each U_p
  assign rd_pq = s_entry(rd_sel_r);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int p = 0; p < ORDERS; p++) begin
        u_or_r[p] <= '0;
      end
    end else if (state_r == ST_SCAN && rd_valid_r) begin
      if (is_u(rd_sel_r)) begin
        u_or_r[OI_W'(rd_sel_r[ORD_W:1])] <= u_or_r[OI_W'(rd_sel_r[ORD_W:1])] | magnitude(i_rd_data);
      end else if (rd_pq[2*ORD_W-1:ORD_W] == rd_pq[ORD_W-1:0] && !rd_sel_r[0]) begin
        diag_val_r[OI_W'(rd_pq[ORD_W-1:0])] <= i_rd_data;
        diag_pos_r[OI_W'(rd_pq[ORD_W-1:0])] <= !i_rd_data[EQ_SUM_W-1] && i_rd_data != '0;
      end
    end
  end

  // s_p in the first cycle, nu in the second
  always_ff @(posedge i_clk) begin
    if (state_r == ST_EXP && count_r == '0) begin
      for (int p = 0; p < ORDERS; p++) begin
        s_exp_r[p] <= '0;
        if (order_en_r[p] && diag_pos_r[p]) begin
          s_exp_r[p] <= (exp_t'(lead_one(diag_val_r[p])) - exp_t'(F - 2)) >>> 1;
        end
        u_exp_r[p] <= exp_t'(lead_one(u_or_r[p]));
        u_any_r[p] <= order_en_r[p] && u_or_r[p] != '0;
      end
      held_r <= (order_en_r[ORDERS-1:0] & ~diag_pos_r) != '0;
    end
    if (state_r == ST_EXP && count_r == CNT_W'(1)) begin
      for (int p = 0; p < ORDERS; p++) begin
        m_exp_r[p] <= u_any_r[p] ? u_exp_r[p] - s_exp_r[p] : EXP_NONE;
      end
    end
    if (state_r == ST_EXP && count_r == CNT_W'(EXP_LAST)) begin
      nu_r <= nu_best == EXP_NONE ? '0 : nu_best - exp_t'(F - 1);
    end
  end

  // largest m_p as a tree of pairs
  always_comb begin
    for (int p = 0; p < 8; p++) begin
      m_level1[p] = p < ORDERS ? m_exp_r[p] : EXP_NONE;
    end
    for (int p = 0; p < 4; p++) begin
      m_level2[p] = m_level1[2*p] > m_level1[2*p+1] ? m_level1[2*p] : m_level1[2*p+1];
    end
    for (int p = 0; p < 2; p++) begin
      m_level3[p] = m_level2[2*p] > m_level2[2*p+1] ? m_level2[2*p] : m_level2[2*p+1];
    end
    nu_best = m_level3[0] > m_level3[1] ? m_level3[0] : m_level3[1];
  end

  // shift of the sum being read, registered with its sel
  always_comb begin
    logic [2*ORD_W-1:0] pq;
    pq    = s_entry(o_rd_sel);
    shift = nu_r + s_exp_r[OI_W'(o_rd_sel[ORD_W:1])];
    if (!is_u(o_rd_sel)) begin
      shift = s_exp_r[OI_W'(pq[2*ORD_W-1:ORD_W])] + s_exp_r[OI_W'(pq[ORD_W-1:0])];
    end
    if (shift < exp_t'(T_MIN)) begin
      shift = exp_t'(T_MIN);
    end else if (shift > exp_t'(T_MAX)) begin
      shift = exp_t'(T_MAX);
    end
  end

  // load: sh(x, t - 1) saturated to PRE_W, then (+1) >>> 1 saturated to W, then the ridge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_valid_r <= '0;
    end else begin
      ld_valid_r <= {ld_valid_r[LOAD_PIPE-2:0], rd_valid_r && state_r == ST_LOAD};
    end
  end

  always_comb begin
    wide    = WIDE_W'($signed(i_rd_data)) <<< (1 - T_MIN);
    shifted = wide >>> (shift_r - exp_t'(T_MIN));
    half_up = (pre_r + PRE_W'(1)) >>> 1;
  end

  always_ff @(posedge i_clk) begin
    ld_sel_r[0] <= rd_sel_r;
    for (int s = 1; s < LOAD_PIPE; s++) begin
      ld_sel_r[s] <= ld_sel_r[s-1];
    end

    pre_r <= shifted[PRE_W-1:0];
    if (shifted[WIDE_W-1:PRE_W-1] != '0 && shifted[WIDE_W-1:PRE_W-1] != '1) begin
      pre_r <= shifted[WIDE_W-1] ? {1'b1, {(PRE_W - 1) {1'b0}}} : {1'b0, {(PRE_W - 1) {1'b1}}};
    end

    norm_r <= half_up[W-1:0];
    if (half_up[PRE_W-1:W-1] != '0 && half_up[PRE_W-1:W-1] != '1) begin
      norm_r <= half_up[PRE_W-1] ? {1'b1, {(W - 1) {1'b0}}} : {1'b0, {(W - 1) {1'b1}}};
    end

    ridge_half_r <= norm_r + (ridge_r == '0 ? val_t'(0) : val_t'(1) <<< (ridge_r - 1'b1));
    value_r      <= norm_r;
  end

  // writes of T (lower triangle, row q and column p) and V, a disabled order reads as identity
  assign ld_sel = ld_sel_r[LOAD_PIPE-1];
  assign ld_pq  = s_entry(ld_sel);
  assign ld_p   = ld_pq[2*ORD_W-1:ORD_W];
  assign ld_q   = ld_pq[ORD_W-1:0];

  always_comb begin
    o_wr_vec   = is_u(ld_sel);
    o_wr_row   = ld_q;
    o_wr_col   = ld_p;
    o_wr_im    = ld_sel[0];
    o_wr_value = '0;
    if (is_u(ld_sel)) begin
      o_wr_row = ld_sel[ORD_W:1];
      o_wr_col = ld_sel[ORD_W:1];
      if (order_en_r[ld_sel[ORD_W:1]]) begin
        o_wr_value = value_r;
      end
    end else if (ld_p == ld_q) begin
      if (!order_en_r[ld_p]) begin
        o_wr_value = ld_sel[0] ? '0 : val_t'(1) <<< F;
      end else if (!ld_sel[0]) begin
        o_wr_value = value_r + (ridge_half_r >>> ridge_r);
      end
    end else if (order_en_r[ld_p] && order_en_r[ld_q]) begin
      o_wr_value = ld_sel[0] ? negate_sat(value_r) : value_r;
    end
  end

  assign o_wr_en = ld_valid_r[LOAD_PIPE-1];
  assign o_done  = state_r == ST_LOAD && count_r == CNT_W'(SELS + LOAD_PIPE);
  assign o_busy  = state_r != ST_IDLE;
  assign o_held  = held_r;
  assign o_nu    = nu_r;

  always_comb begin
    for (int p = 0; p < ORDERS; p++) begin
      o_s_exp[p] = s_exp_r[p];
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_read_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> 32'(o_rd_sel) < SELS);

  a_write_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> state_r == ST_LOAD);

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |->
      shift_r >= exp_t'(T_MIN) && shift_r <= exp_t'(T_MAX));
`endif

endmodule
