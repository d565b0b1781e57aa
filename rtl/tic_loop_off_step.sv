module tic_loop_off_step #(
    parameter int DATA_W = 12,
    parameter int EXP_W  = 8,
    parameter int MEAN_W = 25,
    parameter int STEP_W = 25,
    parameter int KO_W   = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_cold_restart,
    input  logic                     i_start,
    input  logic                     i_off_en,
    input  logic        [  KO_W-1:0] i_ko,
    input  logic                     i_load_ko,
    input  logic                     i_load_shift,
    input  logic signed [ EXP_W-1:0] i_mean_exp,
    input  logic signed [MEAN_W-1:0] i_mean,
    output logic                     o_skip,
    output logic signed [STEP_W-1:0] o_step
);

  localparam int OFF_SHIFT = 21;
  localparam int COUNT_W = 16;

  // larger shifts give the same step, so the shifter stops here
  localparam int RIGHT_MAX = MEAN_W - 1;
  localparam int LEFT_MAX = STEP_W - 1;
  localparam int SHIFT_MAX = RIGHT_MAX > LEFT_MAX ? RIGHT_MAX : LEFT_MAX;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int SHIFTED_W = MEAN_W + LEFT_MAX;

  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;

  localparam shifted_t STEP_MAX = (shifted_t'(1) <<< (STEP_W - 1)) - 1;
  localparam shifted_t STEP_MIN = -STEP_MAX - 1;

  logic        [COUNT_W-1:0] updates_r;
  logic                      skip_r;
  logic        [   KO_W-1:0] updates_log2;
  logic        [   KO_W-1:0] ko_eff_r;
  exp_t                      so_r;
  logic                      round_nxt;
  logic                      round_r;
  logic        [SHIFT_W-1:0] right_nxt;
  logic        [SHIFT_W-1:0] right_r;
  logic        [SHIFT_W-1:0] left_nxt;
  logic        [SHIFT_W-1:0] left_r;
  shifted_t                  shifted_r;
  logic signed [   MEAN_W:0] round_sum;
  logic signed [ STEP_W-1:0] step_nxt;
  logic signed [ STEP_W-1:0] step_r;

  // offset updates since the cold restart, this run included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cold_restart) begin
      updates_r <= '0;
    end else if (i_start && i_off_en && !skip_r && updates_r != '1) begin
      updates_r <= updates_r + 1'b1;
    end
  end

  // the run after the first update saw a window corrected by the old offsets, so it keeps
  // the committed offsets and is not counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cold_restart) begin
      skip_r <= 1'b0;
    end else if (i_start) begin
      skip_r <= !skip_r && i_off_en && updates_r == '0;
    end
  end

  assign o_skip = skip_r;

  always_comb begin
    updates_log2 = '0;
    for (int i = 1; i < COUNT_W; i++) begin
      if (updates_r[i]) begin
        updates_log2 = KO_W'(i);
      end
    end
  end

  // step exponent of the run
  always_ff @(posedge i_clk) begin
    if (i_load_ko) begin
      ko_eff_r <= updates_log2 < i_ko ? updates_log2 : i_ko;
    end
    if (i_load_shift) begin
      so_r <= exp_t'(OFF_SHIFT) + exp_t'(ko_eff_r) - i_mean_exp - exp_t'(DATA_W);
    end
  end

  // a step of 2^0 or more is a left shift, a smaller one rounds
  always_comb begin
    round_nxt = so_r > 0;
    right_nxt = '0;
    left_nxt  = '0;
    if (so_r > exp_t'(RIGHT_MAX)) begin
      right_nxt = SHIFT_W'(RIGHT_MAX);
    end else if (so_r > 0) begin
      right_nxt = SHIFT_W'(so_r - exp_t'(1));
    end
    if (so_r < -exp_t'(LEFT_MAX)) begin
      left_nxt = SHIFT_W'(LEFT_MAX);
    end else if (so_r < 0) begin
      left_nxt = SHIFT_W'(-so_r);
    end
  end

  // so is set long before the update phase, so these follow it a cycle behind
  always_ff @(posedge i_clk) begin
    round_r <= round_nxt;
    right_r <= right_nxt;
    left_r  <= left_nxt;
  end

  // shift
  always_ff @(posedge i_clk) begin
    if (round_r) begin
      shifted_r <= shifted_t'(i_mean) >>> right_r;
    end else begin
      shifted_r <= shifted_t'(i_mean) <<< left_r;
    end
  end

  // round or saturate
  assign round_sum = shifted_r[MEAN_W:0] + (MEAN_W + 1)'(1);

  always_comb begin
    step_nxt = STEP_W'(round_sum >>> 1);
    if (!round_r) begin
      if (shifted_r > STEP_MAX) begin
        step_nxt = STEP_W'(STEP_MAX);
      end else if (shifted_r < STEP_MIN) begin
        step_nxt = STEP_W'(STEP_MIN);
      end else begin
        step_nxt = STEP_W'(shifted_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= step_nxt;
  end

  assign o_step = step_r;

`ifndef SYNTHESIS
  logic first_pending_r;
  logic first_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_pending_r <= 1'b1;
      first_run_r     <= 1'b0;
    end else begin
      if (i_start) begin
        first_run_r <= first_pending_r && i_off_en;
      end
      if (i_cold_restart) begin
        first_pending_r <= 1'b1;
      end else if (i_start && i_off_en && !skip_r) begin
        first_pending_r <= 1'b0;
      end
    end
  end

  a_skip_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r |-> updates_r == COUNT_W'(1));

  a_ko_eff_within_ko :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_shift |-> ko_eff_r <= i_ko);

  a_first_update_full_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_shift && first_run_r |->
                   ko_eff_r == '0);

`endif

endmodule
