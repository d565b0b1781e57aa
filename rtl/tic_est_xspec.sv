module tic_est_xspec
  import tic_pkg::*;
#(
    parameter  int NUM_CH   = 8,
    localparam int IDX_W    = 8,
    localparam int BIN_W    = 32,
    localparam int EXP_W    = 5,
    localparam int WEIGHT_W = 16,
    localparam int Q_W      = 30
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_bin_valid,
    input  logic          [   IDX_W-1:0] i_bin_idx,
    input  logic          [   BIN_W-1:0] i_bin_lo,
    input  logic          [   BIN_W-1:0] i_bin_hi,
    input  logic          [   EXP_W-1:0] i_bin_exp,
    input  logic                         i_wr_buf,
    input  logic                         i_start,
    input  logic                         i_r_we,
    input  logic          [   IDX_W-1:0] i_r_idx,
    input  logic          [WEIGHT_W-1:0] i_r_data,
    output logic                         o_busy,
    output logic                         o_q_valid,
    output logic          [   IDX_W-1:0] o_q_idx,
    output logic          [     Q_W-1:0] o_q,
    output logic          [   EXP_W-1:0] o_q_exp,
    output logic                         o_done,
    output est_blk_sums_t [NUM_CH/2-1:0] o_sum,
    output logic          [   EXP_W-1:0] o_exp
);

  localparam int COMP_W = BIN_W / 2;
  localparam int NU_W = 9;

  // bins f = o + j L of one offset o sit at address o of bank j, or mirrored for j >= M/2
  localparam int MODES = NUM_CH / 2;
  localparam int BANKS = MODES;
  localparam int SPACING = 512 / NUM_CH;
  localparam int OFFSET_W = $clog2(SPACING);
  localparam int BANK_W = $clog2(BANKS);
  localparam int POS_W = $clog2(NUM_CH);

  // two pair lanes at 16 channels, each lane owns every second mode
  localparam int PAIR_LANES = (NUM_CH == 16) ? 2 : 1;
  localparam int STEPS = MODES / PAIR_LANES;
  localparam int STEP_W = $clog2(STEPS);

  // issue to the last block-sum update, lane stages plus the issue register
  localparam int DRAIN_CYCLES = 7;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES);

  // elaboration checks
  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [WEIGHT_W-1:0] weight_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD_LO,
    ST_LOAD_HI,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // spectrum write ports, bin q and bin 256 - q never share a bank
  logic [  BANK_W-1:0] lo_bank;
  logic [  BANK_W-1:0] hi_bank;
  logic [   IDX_W-1:0] hi_idx;
  logic                hi_we;
  logic [   BANKS-1:0] bank_we;
  logic [OFFSET_W-1:0] bank_addr[BANKS];
  bin_t                bank_data[BANKS];

  assign lo_bank = i_bin_idx[IDX_W-1:OFFSET_W];
  assign hi_idx  = -i_bin_idx;
  assign hi_bank = hi_idx[IDX_W-1:OFFSET_W];
  assign hi_we   = (i_bin_idx != '0) && !i_bin_idx[IDX_W-1];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_we[b]   = 1'b0;
      bank_addr[b] = i_bin_idx[OFFSET_W-1:0];
      bank_data[b] = i_bin_lo;
      if (i_bin_valid && lo_bank == BANK_W'(b)) begin
        bank_we[b] = 1'b1;
      end else if (i_bin_valid && hi_we && hi_bank == BANK_W'(b)) begin
        bank_we[b]   = 1'b1;
        bank_addr[b] = hi_idx[OFFSET_W-1:0];
        bank_data[b] = i_bin_hi;
      end
    end
  end

  // spectrum buffers and weights in flip-flops, every bank at or under 4,096 bits
  state_e                 state_r;
  logic                   pass_buf_r;
  logic    [OFFSET_W-1:0] offset_r;
  logic    [OFFSET_W-1:0] rd_addr;
  bin_t                   rd_bin     [    2] [BANKS];
  weight_t                rd_weight  [BANKS];

  assign rd_addr = (state_r == ST_LOAD_HI) ? -offset_r : offset_r;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      bin_t spectrum_r[SPACING];

      always_ff @(posedge i_clk) begin
        if (bank_we[bank] && i_wr_buf == 1'(buffer)) begin
          spectrum_r[bank_addr[bank]] <= bank_data[bank];
        end
      end

      assign rd_bin[buffer][bank] = spectrum_r[rd_addr];
    end
  end

  // every weight is 0 until the first forming
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_weight
    weight_t weight_r[SPACING];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        weight_r <= '{default: '0};
      end else if (i_r_we && i_r_idx[IDX_W-1:OFFSET_W] == BANK_W'(bank)) begin
        weight_r[i_r_idx[OFFSET_W-1:0]] <= i_r_data;
      end
    end

    assign rd_weight[bank] = weight_r[rd_addr];
  end

  // block exponent of each buffer
  logic [EXP_W-1:0] buf_exp_r  [2];
  logic [EXP_W-1:0] pass_exp_r;

  always_ff @(posedge i_clk) begin
    if (i_bin_valid) begin
      buf_exp_r[i_wr_buf] <= i_bin_exp;
    end
    if (i_start) begin
      pass_exp_r <= buf_exp_r[!i_wr_buf];
    end
  end

  // pass sequence: offset groups {o, L - o}, each class, bin position, mode step
  logic               mirror_r;
  logic [  POS_W-1:0] pos_r;
  logic [ STEP_W-1:0] step_r;
  logic [DRAIN_W-1:0] drain_r;
  logic               done_r;
  logic               masked;
  logic               two_classes;
  logic               last_group;
  logic               last_step;
  logic               last_pos;

  assign masked = offset_r <= OFFSET_W'(EST_MASK);
  assign two_classes = (offset_r != '0) && (offset_r != OFFSET_W'(SPACING / 2));
  assign last_group = offset_r == OFFSET_W'(SPACING / 2);
  assign last_step = step_r == (masked ? STEP_W'(1) : STEP_W'(STEPS - 1));
  assign last_pos = pos_r == (masked ? POS_W'(MODES - 1) : POS_W'(NUM_CH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      pass_buf_r <= 1'b0;
      offset_r   <= '0;
      mirror_r   <= 1'b0;
      pos_r      <= '0;
      step_r     <= '0;
      drain_r    <= '0;
      done_r     <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r    <= ST_LOAD_LO;
            pass_buf_r <= !i_wr_buf;
            offset_r   <= '0;
            mirror_r   <= 1'b0;
            pos_r      <= '0;
            step_r     <= '0;
          end
        end
        ST_LOAD_LO: state_r <= ST_LOAD_HI;
        ST_LOAD_HI: state_r <= ST_RUN;
        ST_RUN: begin
          step_r <= last_step ? '0 : step_r + 1'b1;
          if (last_step) begin
            pos_r <= last_pos ? '0 : pos_r + 1'b1;
          end
          if (last_step && last_pos) begin
            if (two_classes && !mirror_r) begin
              mirror_r <= 1'b1;
            end else if (last_group) begin
              state_r <= ST_DRAIN;
              drain_r <= DRAIN_W'(DRAIN_CYCLES - 1);
            end else begin
              state_r  <= ST_LOAD_LO;
              mirror_r <= 1'b0;
              offset_r <= offset_r + 1'b1;
            end
          end
        end
        ST_DRAIN: begin
          drain_r <= drain_r - 1'b1;
          if (drain_r == '0) begin
            state_r <= ST_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // bins and weights of the current group
  bin_t    group_bin_r   [NUM_CH];
  weight_t group_weight_r[NUM_CH];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (state_r == ST_LOAD_LO) begin
        group_bin_r[b]    <= rd_bin[pass_buf_r][b];
        group_weight_r[b] <= rd_weight[b];
      end
      if (state_r == ST_LOAD_HI) begin
        group_bin_r[BANKS+b]    <= rd_bin[pass_buf_r][b];
        group_weight_r[BANKS+b] <= rd_weight[b];
      end
    end
  end

  // group entry of bin position j, the upper half of a class is the conjugate of the other class
  function automatic logic [POS_W-1:0] entry_of(input logic mirror, input logic [POS_W-1:0] pos);
    logic upper;
    upper = pos[POS_W-1];
    return {mirror ^ upper, upper ? ~pos[POS_W-2:0] : pos[POS_W-2:0]};
  endfunction

  function automatic bin_t conj_if(input logic upper, input bin_t bin);
    logic signed [COMP_W-1:0] im;
    im = bin[BIN_W-1:COMP_W];
    return upper ? {-im, bin[COMP_W-1:0]} : bin;
  endfunction

  // issue
  logic [OFFSET_W-1:0] class_offset;
  logic [    NU_W-1:0] bin_f;
  logic                issue_pair;
  logic                issue_q;

  assign class_offset = mirror_r ? -offset_r : offset_r;
  assign bin_f = {pos_r, class_offset};
  assign issue_pair = (state_r == ST_RUN) && !masked;
  assign issue_q = (state_r == ST_RUN) && (step_r == '0) && !pos_r[POS_W-1] && (bin_f != '0);

  bin_t                     pair_f_r;
  logic signed [  NU_W-1:0] pair_nu_r;
  logic                     pair_valid_r;
  logic        [STEP_W-1:0] pair_step_r;
  bin_t                     pair_g_r     [PAIR_LANES];
  weight_t                  pair_weight_r[PAIR_LANES];
  logic                     q_valid_r    [         3];
  logic        [ IDX_W-1:0] q_idx_r      [         3];

  // lane l pairs f with bin g = f + (step PAIR_LANES + l + 1) L
  logic        [ POS_W-1:0] pos_g        [PAIR_LANES];

  always_comb begin
    for (int l = 0; l < PAIR_LANES; l++) begin
      pos_g[l] = pos_r + POS_W'(int'(step_r) * PAIR_LANES + l + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    pair_f_r    <= conj_if(pos_r[POS_W-1], group_bin_r[entry_of(mirror_r, pos_r)]);
    pair_nu_r   <= bin_f;
    pair_step_r <= step_r;
    for (int l = 0; l < PAIR_LANES; l++) begin
      pair_g_r[l]      <= conj_if(pos_g[l][POS_W-1], group_bin_r[entry_of(mirror_r, pos_g[l])]);
      pair_weight_r[l] <= group_weight_r[entry_of(mirror_r, pos_g[l])];
    end
    q_idx_r[0] <= bin_f[IDX_W-1:0];
    q_idx_r[1] <= q_idx_r[0];
    q_idx_r[2] <= q_idx_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      q_valid_r    <= '{default: 1'b0};
    end else begin
      pair_valid_r <= issue_pair;
      q_valid_r[0] <= issue_q;
      q_valid_r[1] <= q_valid_r[0];
      q_valid_r[2] <= q_valid_r[1];
    end
  end

  // |Y(f)|^2, shared by the lanes
  logic signed [BIN_W-1:0] sq_re_r;
  logic signed [BIN_W-1:0] sq_im_r;
  logic        [  Q_W-1:0] q_r;

  always_ff @(posedge i_clk) begin
    sq_re_r <= $signed(pair_f_r[COMP_W-1:0]) * $signed(pair_f_r[COMP_W-1:0]);
    sq_im_r <= $signed(pair_f_r[BIN_W-1:COMP_W]) * $signed(pair_f_r[BIN_W-1:COMP_W]);
    q_r     <= Q_W'(sq_re_r + sq_im_r);
  end

  // pair lanes
  est_blk_sums_t [STEPS-1:0] lane_sum[PAIR_LANES];

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_lane
    tic_est_xspec_lane #(
        .SLOTS   (STEPS),
        .BIN_W   (BIN_W),
        .WEIGHT_W(WEIGHT_W),
        .NU_W    (NU_W),
        .Q_W     (Q_W)
    ) u_lane (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_clear (i_start),
        .i_valid (pair_valid_r),
        .i_slot  (pair_step_r),
        .i_bin_f (pair_f_r),
        .i_bin_g (pair_g_r[lane]),
        .i_weight(pair_weight_r[lane]),
        .i_nu    (pair_nu_r),
        .i_q     (q_r),
        .o_sum   (lane_sum[lane])
    );

    for (genvar step = 0; step < STEPS; step++) begin : g_mode
      assign o_sum[step*PAIR_LANES+lane] = lane_sum[lane][step];
    end
  end

  assign o_busy    = state_r != ST_IDLE;
  assign o_done    = done_r;
  assign o_exp     = pass_exp_r;
  assign o_q_valid = q_valid_r[2];
  assign o_q_idx   = q_idx_r[2];
  assign o_q       = q_r;
  assign o_q_exp   = pass_exp_r;

`ifndef SYNTHESIS
  logic [255:0] q_seen_r;
  logic         pass_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_seen_r    <= '0;
      pass_open_r <= 1'b0;
    end else begin
      if (o_done) begin
        pass_open_r <= 1'b0;
      end
      if (i_start) begin
        q_seen_r    <= '0;
        pass_open_r <= 1'b1;
      end else if (o_q_valid) begin
        q_seen_r[o_q_idx] <= 1'b1;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !o_busy && (!pass_open_r || o_done));

  a_weight_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_we |-> !o_busy && i_r_idx != '0);

  a_bin_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_valid |-> i_bin_idx <= 8'd128);

  a_bin_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bin_valid && o_busy |-> i_wr_buf != pass_buf_r);

  a_q_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_q_valid |-> pass_open_r && o_q_idx != '0 && !q_seen_r[o_q_idx]);

  a_q_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_q_valid |=> !o_q_valid);

  a_q_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> &q_seen_r[255:1]);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> pass_open_r);
`endif

endmodule
