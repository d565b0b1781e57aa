package tic_eq_pkg;

  // stream format, shared with the calibration engine
  localparam int EQ_LANES = 16;
  localparam int EQ_OUT_W = 16;
  localparam int EQ_LATENCY = 10;
  localparam int EQ_IN_STAGES = 1;
  localparam int EQ_BASIS_STAGES = 4;
  localparam int EQ_APPLY_STAGES = EQ_LATENCY - EQ_IN_STAGES - EQ_BASIS_STAGES;

  // input scaled to the output width, so full scale maps to full scale
  localparam int X_W = EQ_OUT_W;

  // basis outputs b_1 .. b_P, three fraction bits below the output lsb
  localparam int B_W = 22;
  localparam int B_FRAC = 3;

  // orders 0 .. P with P = EQ_SHAPES + 1: gain, skew, then the pole-offset shapes
  localparam int MAX_SHAPES = 3;
  localparam int MAX_ORDERS = MAX_SHAPES + 2;
  localparam int EQ_ORDER_W = $clog2(MAX_ORDERS);

  function automatic int eq_orders(input int eq_shapes);
    return eq_shapes + 2;
  endfunction

  // correction coefficients, y = x - sum_p c_p * b_p with b_0 = x
  localparam int COEF_W = 18;
  localparam int COEF_FRAC = 20;

  // loop state keeps extra fraction bits below the active lsb
  localparam int EQ_STATE_FRAC = 10;
  localparam int EQ_STATE_W = COEF_W + EQ_STATE_FRAC;

  // coefficient set counter, advanced by every swap that changes a coefficient
  localparam int SWAP_W = 16;

  // epoch sums from the estimator to the solve: per mode, U_p for every order, then the
  // upper triangle of S row by row (p <= q), each entry as a real then an imaginary part
  // the solve is not instantiated at the top until the estimator is, so these are unused there
  /* verilator lint_off UNUSEDPARAM */
  localparam int EQ_SUM_W = 64;
  localparam int EQ_SEL_W = 6;
  /* verilator lint_on UNUSEDPARAM */

  function automatic int eq_sels(input int eq_shapes);
    int orders;
    orders = eq_shapes + 2;
    return 2 * orders + orders * (orders + 1);
  endfunction

  // largest magnitude of a coefficient per order: gain, skew, then the shapes
  function automatic int eq_coef_clamp(input int order);
    if (order == 0) return 65536;
    if (order == 1) return 32768;
    return 131071;
  endfunction

  function automatic logic eq_coef_legal(input logic [COEF_W-1:0] value, input int order);
    logic signed [31:0] wide;
    wide = 32'($signed(value));
    return wide >= -eq_coef_clamp(order) && wide <= eq_coef_clamp(order);
  endfunction

  // words are corrected with the bank read this many cycles after i_data
  localparam int EQ_COEF_READ = EQ_IN_STAGES + EQ_BASIS_STAGES;

  typedef enum logic [1:0] {
    EQ_MODE_BYPASS   = 2'd0,
    EQ_MODE_FROZEN   = 2'd1,
    EQ_MODE_TRACKING = 2'd2
  } eq_mode_e;

  // register map
  localparam int EQ_APB_ADDR_W = 12;
  localparam logic [31:0] EQ_BLOCK_ID = 32'h5449_4551;
  localparam logic [31:0] EQ_BLOCK_VERSION = 32'h0001_0000;

  localparam logic [11:0] EQ_REG_ID = 12'h000;
  localparam logic [11:0] EQ_REG_VERSION = 12'h004;
  localparam logic [11:0] EQ_REG_CONFIG = 12'h008;
  localparam logic [11:0] EQ_REG_CTRL = 12'h010;
  localparam logic [11:0] EQ_REG_APPLY = 12'h014;
  localparam logic [11:0] EQ_REG_FG = 12'h200;
  localparam logic [11:0] EQ_REG_ACT = 12'h400;
  localparam logic [11:0] EQ_REG_SWAP_COUNT = 12'h600;
  localparam logic [11:0] EQ_REG_STATUS = 12'h700;
  localparam logic [11:0] EQ_REG_STICKY_OVR = 12'h704;
  localparam logic [11:0] EQ_REG_STICKY_OSAT = 12'h708;
  localparam logic [11:0] EQ_REG_IRQ_EN = 12'h710;
  localparam logic [11:0] EQ_REG_IRQ_STATUS = 12'h714;

  // coefficient registers at base + 0x40 * order + 4 * channel
  localparam int EQ_ORDER_STRIDE_LOG2 = 6;

  // interrupt bit of saturation, bits 0 and 2 are kept for converged and hold
  localparam int EQ_IRQ_SATURATION = 1;

  localparam int EQ_DROP_W = 16;

  // solve: fraction bits of the normalised system, operand width and reciprocal width
  /* verilator lint_off UNUSEDPARAM */
  localparam int EQ_SOLVE_FRAC = 30;
  localparam int EQ_SOLVE_W = EQ_SOLVE_FRAC + 18;
  localparam int EQ_REC_W = EQ_SOLVE_FRAC + 2;
  /* verilator lint_on UNUSEDPARAM */

endpackage
