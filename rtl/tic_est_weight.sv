module tic_est_weight
  import tic_pkg::*;
  import tic_est_tables_pkg::*;
#(
    parameter  int NUM_CH  = 8,
    localparam int ROW_W   = EST_ROW_IDX_W,
    localparam int POS_W   = $clog2(NUM_CH),
    localparam int Q_W     = 30,
    localparam int EXP_W   = EST_EXP_W,
    localparam int FLOOR_W = 5,
    localparam int R_W     = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_q_valid,
    input  logic          [  ROW_W-1:0]          i_q_row,
    input  logic          [  POS_W-1:0]          i_q_pos,
    input  logic                                 i_q_last,
    input  logic          [    Q_W-1:0]          i_q,
    input  logic          [  EXP_W-1:0]          i_q_exp,
    input  logic                                 i_p_add,
    input  logic                                 i_form,
    input  logic          [FLOOR_W-1:0]          i_floor_log2,
    output logic                                 o_forming,
    output logic                                 o_r_we,
    output logic          [  ROW_W-1:0]          o_r_row,
    output logic          [ NUM_CH-1:0][R_W-1:0] o_r_data,
    output est_beat_ctx_t                        o_beat
);

  localparam int SPACING = 512 / NUM_CH;
  localparam int ROWS = est_rows(NUM_CH);
  localparam int ADDR_W = $clog2(ROWS);
  localparam int FIRST_ROW = EST_MASK + 1;
  localparam int LAST_ROW = SPACING / 2;
  localparam int HALF = NUM_CH / 2;
  localparam int SPACING_W = $clog2(SPACING);
  localparam int BIN_W = EST_BIN_IDX_W;

  // power statistic, one row of NUM_CH bins a word, and its total
  localparam int P_W = 48;
  localparam int TOT_W = P_W + 8;
  localparam int PROW_W = NUM_CH * P_W;
  localparam logic [P_W-1:0] P_MAX = '1;

  // q << 2E before the 16-bit drop, E at most 18
  localparam int EXP_MAX = 18;
  localparam int Q_DROP = 16;
  localparam int TERM_W = Q_W + 2 * EXP_MAX;
  localparam int TERM_KEEP_W = TERM_W - Q_DROP;

  // floor and dividers, four quotients at a time
  localparam int FLOOR_SHIFT = 8;
  localparam int DEN_W = P_W + 1;
  localparam int STEP_W = $clog2(R_W);
  localparam int DIVIDERS = 4;
  localparam int GROUPS = NUM_CH / DIVIDERS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (NUM_CH != 4 && NUM_CH != 8 && NUM_CH != 16) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end

  typedef logic [P_W-1:0] power_t;

  typedef enum logic [3:0] {
    ST_CLEAR,
    ST_IDLE,
    ST_DRAIN,
    ST_TOTAL,
    ST_SETTLE,
    ST_FLOOR,
    ST_READ,
    ST_SETUP,
    ST_STEP,
    ST_BEAT
  } state_e;

  state_e               state_r;
  logic   [  ROW_W-1:0] row_r;
  logic   [  POS_W-1:0] pos_r;
  logic   [GROUP_W-1:0] group_r;
  logic   [ STEP_W-1:0] step_r;
  logic   [FLOOR_W-1:0] floor_log2_r;
  logic                 last_row;
  logic                 last_pos;
  logic                 last_group;
  logic                 last_step;

  assign last_row   = row_r == ROW_W'(LAST_ROW);
  assign last_pos   = pos_r == (last_row ? POS_W'(HALF - 1) : POS_W'(NUM_CH - 1));
  assign last_group = group_r == GROUP_W'(GROUPS - 1);
  assign last_step  = step_r == STEP_W'(R_W - 1);

  // beat steps after the last weight row, lo and hi load divider 0 in step 0 and divide in 1 .. 16
  localparam int BEAT_STEP_W = $clog2(EST_BEAT_FORM + 1);

  logic [BEAT_STEP_W-1:0] beat_step_r;
  logic                   beat_load;
  logic                   beat_div_step;
  logic                   beat_div_last;
  logic                   beat_last;

  assign beat_load     = state_r == ST_BEAT && beat_step_r == '0;
  assign beat_div_step = state_r == ST_BEAT && beat_step_r != '0 && int'(beat_step_r) <= R_W;
  assign beat_div_last = state_r == ST_BEAT && int'(beat_step_r) == R_W;
  assign beat_last     = state_r == ST_BEAT && int'(beat_step_r) == EST_BEAT_FORM;

  // accumulation, the row of P is read at the first q of a row and written after the last
  logic                     acc_on;
  logic                     acc_first;
  logic                     row_open_r;
  logic                     wb_pend_r;
  logic   [     ADDR_W-1:0] wb_row_r;
  logic   [TERM_KEEP_W-1:0] term_keep;
  power_t                   term;
  power_t                   term_row_r [NUM_CH];
  logic                     acc_busy;

  assign acc_on    = state_r == ST_IDLE && i_q_valid && i_p_add;
  assign acc_first = acc_on && !row_open_r;
  assign acc_busy  = row_open_r || wb_pend_r;

  // ram port, one access a cycle
  logic                ram_en;
  logic                ram_we;
  logic   [ADDR_W-1:0] ram_addr;
  logic   [PROW_W-1:0] ram_wdata;
  logic   [PROW_W-1:0] ram_rdata;
  logic   [ADDR_W-1:0] clear_row_r;
  power_t              p_rd        [NUM_CH];
  power_t              p_acc       [NUM_CH];

  for (genvar j = 0; j < NUM_CH; j++) begin : g_elem
    logic [P_W:0] sum;

    assign p_rd[j]  = ram_rdata[j*P_W+:P_W];
    assign sum      = {1'b0, p_rd[j]} + {1'b0, term_row_r[j]};
    assign p_acc[j] = sum[P_W] ? P_MAX : sum[P_W-1:0];
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = ADDR_W'(row_r);
    ram_wdata = '0;
    unique case (state_r)
      ST_CLEAR: begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = clear_row_r;
      end
      ST_IDLE, ST_DRAIN: begin
        if (wb_pend_r) begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = wb_row_r;
          for (int j = 0; j < NUM_CH; j++) begin
            ram_wdata[j*P_W+:P_W] = p_acc[j];
          end
        end else if (acc_first) begin
          ram_en   = 1'b1;
          ram_addr = ADDR_W'(i_q_row);
        end
      end
      ST_TOTAL: ram_en = pos_r == '0;
      ST_READ:  ram_en = 1'b1;
      ST_STEP: begin
        // the row is cleared once its quotients are loaded
        ram_en = group_r == '0 && step_r == '0;
        ram_we = 1'b1;
      end
      default:  ;
    endcase
  end

  tic_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(PROW_W)
  ) u_power (
      .i_clk  (i_clk),
      .i_en   (ram_en && i_rst_n),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // power term, sat48u((q << 2E) >>> 16)
  assign term_keep = TERM_KEEP_W'((TERM_W'(i_q) << {i_q_exp, 1'b0}) >> Q_DROP);
  assign term = (|term_keep[TERM_KEEP_W-1:P_W]) ? P_MAX : term_keep[P_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_open_r <= 1'b0;
      wb_pend_r  <= 1'b0;
    end else begin
      wb_pend_r <= acc_on && i_q_last;
      if (acc_on) begin
        row_open_r <= !i_q_last;
      end
    end
  end

  // an element that takes no q in a row adds zero
  always_ff @(posedge i_clk) begin
    if (acc_on && i_q_last) begin
      wb_row_r <= ADDR_W'(i_q_row);
    end
    for (int j = 0; j < NUM_CH; j++) begin
      if (acc_on && i_q_pos == POS_W'(j)) begin
        term_row_r[j] <= term;
      end else if (wb_pend_r || state_r == ST_CLEAR) begin
        term_row_r[j] <= '0;
      end
    end
  end

  // sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_CLEAR;
      clear_row_r <= '0;
      row_r       <= '0;
      pos_r       <= '0;
      group_r     <= '0;
      step_r      <= '0;
      beat_step_r <= '0;
    end else begin
      case (state_r)
        ST_CLEAR: begin
          clear_row_r <= clear_row_r + 1'b1;
          if (clear_row_r == ADDR_W'(ROWS - 1)) begin
            state_r <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (i_form) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!acc_busy) begin
            state_r <= ST_TOTAL;
            row_r   <= ROW_W'(FIRST_ROW);
            pos_r   <= '0;
          end
        end
        ST_TOTAL: begin
          pos_r <= pos_r + 1'b1;
          if (last_pos) begin
            pos_r <= '0;
            if (last_row) begin
              state_r <= ST_SETTLE;
            end else begin
              row_r <= row_r + 1'b1;
            end
          end
        end
        ST_SETTLE: state_r <= ST_FLOOR;
        ST_FLOOR: begin
          state_r <= ST_READ;
          row_r   <= ROW_W'(FIRST_ROW);
        end
        ST_READ: begin
          state_r <= ST_SETUP;
          group_r <= '0;
        end
        ST_SETUP: begin
          state_r <= ST_STEP;
          step_r  <= '0;
        end
        ST_STEP: begin
          step_r <= step_r + 1'b1;
          if (last_step) begin
            group_r <= group_r + 1'b1;
            state_r <= ST_SETUP;
            if (last_group) begin
              row_r   <= row_r + 1'b1;
              state_r <= last_row ? ST_BEAT : ST_READ;
            end
          end
        end
        ST_BEAT: begin
          beat_step_r <= beat_step_r + 1'b1;
          if (beat_last) begin
            state_r     <= ST_IDLE;
            beat_step_r <= '0;
          end
        end
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_form) begin
      floor_log2_r <= i_floor_log2;
    end
  end

  // total of the unmasked bins, one a cycle, and the largest P of bins 4 .. 252
  logic               take_r;
  logic   [POS_W-1:0] take_pos_r;
  logic   [BIN_W-1:0] take_bin_r;
  logic               take_in_range_r;
  power_t             take_p;
  logic   [BIN_W-1:0] total_bin;
  logic   [TOT_W-1:0] total_r;
  power_t             peak_p_r;
  logic   [BIN_W-1:0] peak_bin_r;
  power_t             floor_shifted;
  power_t             floor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= state_r == ST_TOTAL;
    end
  end

  // element j of a row is bin c + L j, and 512 - c - L j in the upper half
  assign total_bin = (int'(pos_r) < HALF) ? BIN_W'(int'(row_r) + SPACING * int'(pos_r))
      : BIN_W'(512 - int'(row_r) - SPACING * int'(pos_r));
  assign take_p = p_rd[take_pos_r];

  always_ff @(posedge i_clk) begin
    take_pos_r      <= pos_r;
    take_bin_r      <= total_bin;
    take_in_range_r <= int'(total_bin) >= EST_BEAT_LO && int'(total_bin) <= EST_BEAT_HI;
    if (state_r == ST_DRAIN) begin
      total_r <= '0;
    end else if (take_r) begin
      total_r <= total_r + TOT_W'(take_p);
    end
  end

  // the key holds the bin inverted so that the lower bin wins a tie, and bin 255 keys as zero
  always_ff @(posedge i_clk) begin
    if (state_r == ST_DRAIN) begin
      peak_p_r   <= '0;
      peak_bin_r <= '1;
    end else if (take_r && take_in_range_r && {take_p, ~take_bin_r} > {peak_p_r, ~peak_bin_r}) begin
      peak_p_r   <= take_p;
      peak_bin_r <= take_bin_r;
    end
  end

  // F = max(1, Ptot >> (8 + FLOOR_LOG2))
  assign floor_shifted = P_W'(total_r >> FLOOR_SHIFT) >> floor_log2_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FLOOR) begin
      floor_r <= (floor_shifted == '0) ? P_W'(1) : floor_shifted;
    end
  end

  // P of bins b - 3, b - 1, b, b + 1 and b + 3, one per cycle in the first five steps of group 0
  // of their rows, while p_rd still holds the row that the weight pass clears
  localparam int NEAR = 5;
  localparam int NEAR_M3 = 0;
  localparam int NEAR_M1 = 1;
  localparam int NEAR_B = 2;
  localparam int NEAR_P1 = 3;
  localparam int NEAR_P3 = 4;
  localparam int NEAR_OFFSET[NEAR] = '{-3, -1, 0, 1, 3};
  localparam int NEAR_SIDE = 3;

  // a class above L/2 sits reversed in the upper half of row L - c
  function automatic logic [ROW_W+POS_W-1:0] bin_place(input logic [BIN_W-1:0] bin);
    logic [SPACING_W-1:0] cls;
    logic [    POS_W-1:0] col;
    cls = bin[SPACING_W-1:0];
    col = POS_W'(bin[BIN_W-1:SPACING_W]);
    if (int'(cls) <= SPACING / 2) begin
      return {ROW_W'(cls), col};
    end
    return {ROW_W'(SPACING - int'(cls)), POS_W'(NUM_CH - 1) - col};
  endfunction

  logic   [    ROW_W-1:0] near_row_r[NEAR];
  logic   [    POS_W-1:0] near_pos_r[NEAR];
  power_t                 near_p_r  [NEAR];
  logic                   near_scan;
  logic                   near_hit;
  logic   [    POS_W-1:0] near_pos;
  logic   [SPACING_W-1:0] peak_cls;
  logic                   line_bins;
  power_t                 peak_down;
  logic                   line_r;
  logic                   upper_r;
  power_t                 ratio_lo;
  power_t                 ratio_hi;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FLOOR) begin
      for (int t = 0; t < NEAR; t++) begin
        {near_row_r[t], near_pos_r[t]} <= bin_place(BIN_W'(int'(peak_bin_r) + NEAR_OFFSET[t]));
      end
    end
  end

  assign near_scan = state_r == ST_STEP && group_r == '0 && int'(step_r) < NEAR;

  always_comb begin
    near_pos = '0;
    near_hit = 1'b0;
    for (int t = 0; t < NEAR; t++) begin
      if (int'(step_r) == t) begin
        near_pos = near_pos_r[t];
        near_hit = near_row_r[t] == row_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NEAR; t++) begin
      if (near_scan && near_hit && int'(step_r) == t) begin
        near_p_r[t] <= p_rd[near_pos];
      end
    end
  end

  // line tests, with P >= 64 Q taken as (P >> 6) >= Q to keep every compare at 48 bits
  assign peak_cls = peak_bin_r[SPACING_W-1:0];
  assign line_bins = int'(peak_cls) > EST_MASK + NEAR_SIDE
      && int'(peak_cls) < SPACING - EST_MASK - NEAR_SIDE;
  assign peak_down = near_p_r[NEAR_B] >> EST_BEAT_RISE_LOG2;

  always_ff @(posedge i_clk) begin
    line_r <= line_bins && near_p_r[NEAR_B] > near_p_r[NEAR_M1]
        && near_p_r[NEAR_B] >= near_p_r[NEAR_P1]
        && near_p_r[NEAR_M3] <= peak_down && near_p_r[NEAR_P3] <= peak_down;
    upper_r <= near_p_r[NEAR_P1] >= near_p_r[NEAR_M1];
  end

  assign ratio_lo = upper_r ? near_p_r[NEAR_M1] : near_p_r[NEAR_P1];
  assign ratio_hi = upper_r ? near_p_r[NEAR_P1] : near_p_r[NEAR_M1];

  // restoring division of 2^16 F by P + F, one quotient bit a cycle
  // F < P + F unless P is 0, so the integer part is 0 and the remainder starts at F
  // P = 0 leaves the remainder at F and gives 16 ones, which is the clamp at 65535
  // divider 0 then takes 2^16 lo / hi of the beat, where lo = hi (hi = 0 too) gives the clamp
  logic [R_W-1:0] r_row_r [  NUM_CH];
  logic [R_W-1:0] quotient[DIVIDERS];

  for (genvar d = 0; d < DIVIDERS; d++) begin : g_div
    localparam bit BEAT = d == 0;

    logic               step;
    logic   [DEN_W-1:0] den_r;
    logic   [DEN_W-1:0] rem_r;
    logic   [DEN_W-1:0] rem_nxt;
    logic   [  DEN_W:0] trial;
    logic   [DEN_W+1:0] diff;
    logic               quo_bit;
    logic   [  R_W-2:0] quo_r;
    power_t             p_elem;

    assign p_elem  = p_rd[(int'(group_r)%GROUPS)*DIVIDERS+d];
    assign step    = state_r == ST_STEP || (BEAT && beat_div_step);
    assign trial   = {rem_r, 1'b0};
    assign diff    = {1'b0, trial} - {2'b0, den_r};
    assign quo_bit = !diff[DEN_W+1];

    always_comb begin
      rem_nxt = trial[DEN_W-1:0];
      if (quo_bit) begin
        rem_nxt = diff[DEN_W-1:0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (BEAT && beat_load) begin
        den_r <= DEN_W'(ratio_hi);
        rem_r <= DEN_W'(ratio_lo);
        quo_r <= '0;
      end else if (state_r == ST_SETUP) begin
        den_r <= DEN_W'(p_elem) + DEN_W'(floor_r);
        rem_r <= DEN_W'(floor_r);
        quo_r <= '0;
      end else if (step) begin
        rem_r <= rem_nxt;
        quo_r <= {quo_r[R_W-3:0], quo_bit};
      end
    end

    assign quotient[d] = {quo_r, quo_bit};

`ifndef SYNTHESIS
    a_rem_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> rem_r <= den_r);
`endif
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_STEP && last_step) begin
      for (int d = 0; d < DIVIDERS; d++) begin
        r_row_r[(int'(group_r)%GROUPS)*DIVIDERS+d] <= quotient[d];
      end
    end
  end

  // beat fraction, frequency, mode and factor, settled well before the last beat step
  localparam int THR_N = $size(EST_BEAT_THR);
  localparam int COUNT_W = $clog2(THR_N + 1);
  localparam int FRAC_W = COUNT_W + 1;
  localparam int TWICE_W = EST_BEAT_FQ_W + 2;
  localparam int ERR_W = EST_BEAT_FRAC + SPACING_W;
  localparam int MULT_W = TWICE_W - ERR_W;
  localparam int ERR_MAX = EST_BEAT_BINS << EST_BEAT_FRAC;
  localparam int DIST_W = $clog2($size(EST_BEAT_RI));
  localparam int PROD_W = 2 * EST_BEAT_TAB_W;
  localparam int FACTOR_SHIFT = 10;
  localparam int BEAT_DEPTH = R_W + 9;

  if (BEAT_DEPTH > EST_BEAT_FORM) begin : g_bad_beat_depth
    $error("the beat line needs more than EST_BEAT_FORM cycles");
  end

  logic          [            R_W-1:0] rho_r;
  logic          [          THR_N-1:0] above_r;
  logic          [        COUNT_W-1:0] count_r;
  logic signed   [         FRAC_W-1:0] frac;
  logic signed   [         FRAC_W-1:0] frac_r;
  logic          [  EST_BEAT_FQ_W-1:0] freq_r;
  logic          [        TWICE_W-1:0] twice;
  logic          [         MULT_W-1:0] mult_r;
  logic signed   [          ERR_W-1:0] err_r;
  logic signed   [            ERR_W:0] offset;
  logic                                err_in_range;
  logic                                taken_r;
  logic          [EST_BEAT_MODE_W-1:0] mode_r;
  logic                                mirror_r;
  logic          [         DIST_W-1:0] dist_r;
  logic          [ EST_BEAT_TAB_W-1:0] rn_r;
  logic          [ EST_BEAT_TAB_W-1:0] ri_r;
  logic          [         PROD_W-1:0] prod_r;
  logic          [   EST_BEAT_F_W-1:0] factor_r;
  est_beat_ctx_t                       beat_next;
  est_beat_ctx_t                       beat_r;

  always_ff @(posedge i_clk) begin
    if (beat_div_last) begin
      rho_r <= quotient[0];
    end
  end

  // x = sg * count of THR[i] above rho, fq = 64 b + x
  assign frac = upper_r ? FRAC_W'(count_r) : -FRAC_W'(count_r);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < THR_N; i++) begin
      above_r[i] <= rho_r < EST_BEAT_THR[i];
    end
    count_r <= COUNT_W'($countones(above_r));
    frac_r  <= frac;
    freq_r  <= EST_BEAT_FQ_W'(int'(peak_bin_r) * (1 << EST_BEAT_FRAC) + int'(frac));
  end

  // m the multiple of L nearest to 2 fq, e = 2 fq - 64 L m in [-32 L, 32 L)
  assign twice = TWICE_W'(2 * int'(freq_r) + (SPACING << (EST_BEAT_FRAC - 1)));

  always_ff @(posedge i_clk) begin
    mult_r <= twice[TWICE_W-1:ERR_W];
    err_r  <= signed'(twice[ERR_W-1:0] - ERR_W'(SPACING << (EST_BEAT_FRAC - 1)));
  end

  assign err_in_range = int'(err_r) >= -ERR_MAX && int'(err_r) <= ERR_MAX;
  assign offset = (ERR_W + 1)'(err_r) - (ERR_W + 1)'(frac_r);

  // |e - x| is a table index only for |e| <= 128, and a line outside that is not taken
  always_ff @(posedge i_clk) begin
    taken_r <= line_r && mult_r[0] && err_in_range;
    if (2 * int'(mult_r) < NUM_CH) begin
      mode_r   <= EST_BEAT_MODE_W'(mult_r);
      mirror_r <= 1'b0;
    end else begin
      mode_r   <= EST_BEAT_MODE_W'(NUM_CH - int'(mult_r));
      mirror_r <= 1'b1;
    end
    dist_r <= '0;
    if (err_in_range) begin
      dist_r <= DIST_W'(offset < 0 ? -offset : offset);
    end
  end

  // F = rnd(RN[|x|] RI[|e - x|], 10)
  always_ff @(posedge i_clk) begin
    rn_r     <= EST_BEAT_RN[count_r];
    ri_r     <= EST_BEAT_RI[dist_r];
    prod_r   <= PROD_W'(rn_r) * PROD_W'(ri_r);
    factor_r <= EST_BEAT_F_W'((prod_r + PROD_W'(1 << (FACTOR_SHIFT - 1))) >> FACTOR_SHIFT);
  end

  // written in the last forming cycle, so it changes together with the weights
  always_comb begin
    beat_next = '0;
    if (taken_r) begin
      beat_next.valid  = 1'b1;
      beat_next.bin    = peak_bin_r;
      beat_next.mode   = mode_r;
      beat_next.mirror = mirror_r;
      beat_next.freq   = freq_r;
      beat_next.factor = factor_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (beat_last) begin
      beat_r <= beat_next;
    end
  end

  assign o_beat = beat_r;

  // weight rows; rows 0 .. MASK are zero, and in row L/2 the upper half mirrors the lower
  logic             r_we_r;
  logic             r_zero_r;
  logic             r_mirror_r;
  logic [ROW_W-1:0] r_row_out_r;
  logic             zero_write;
  logic             row_write;

  assign zero_write = state_r == ST_TOTAL && row_r == ROW_W'(FIRST_ROW) && int'(pos_r) < FIRST_ROW;
  assign row_write  = state_r == ST_STEP && last_step && last_group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_we_r <= 1'b0;
    end else begin
      r_we_r <= zero_write || row_write;
    end
  end

  always_ff @(posedge i_clk) begin
    r_zero_r    <= zero_write;
    r_mirror_r  <= last_row;
    r_row_out_r <= zero_write ? ROW_W'(pos_r) : row_r;
  end

  always_comb begin
    for (int j = 0; j < NUM_CH; j++) begin
      o_r_data[j] = r_row_r[j];
      if (r_mirror_r && j >= HALF) begin
        o_r_data[j] = r_row_r[NUM_CH-1-j];
      end
      if (r_zero_r) begin
        o_r_data[j] = '0;
      end
    end
  end

  assign o_forming = !(state_r == ST_IDLE || state_r == ST_CLEAR) || r_we_r;
  assign o_r_we    = r_we_r;
  assign o_r_row   = r_row_out_r;

`ifndef SYNTHESIS
  localparam int BINS = 256 - 5 * NUM_CH / 2;
  localparam int FORM_CYCLES = 6 + BINS + (SPACING / 2 - EST_MASK) * (1 + 17 * GROUPS)
      + EST_BEAT_FORM;

  int form_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_forming) begin
      form_count_r <= 0;
    end else begin
      form_count_r <= form_count_r + 1;
    end
  end

  // q stream
  a_q_exp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid |-> i_q_exp <= EXP_W'(EXP_MAX));
  a_q_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid |-> int'(i_q_row) >= FIRST_ROW && int'(i_q_row) <= LAST_ROW
      && !(int'(i_q_row) == LAST_ROW && int'(i_q_pos) >= HALF));
  a_q_not_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_valid |-> state_r == ST_IDLE);

  // the rows of a pass do not interleave, and the write back finds the port free
  logic [ROW_W-1:0] open_row_r;

  always_ff @(posedge i_clk) begin
    if (acc_first) begin
      open_row_r <= i_q_row;
    end
  end

  a_q_same_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_on && row_open_r |-> i_q_row == open_row_r);
  a_q_not_at_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_pend_r |-> !acc_on);
  a_q_add_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_open_r && i_q_valid |-> i_p_add);

  // forming
  a_form_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form |-> !o_forming);
  a_form_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form |-> state_r != ST_CLEAR);
  a_forming_follows_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form |=> o_forming);
  a_r_we_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_we |-> o_forming);

  // forming from i_form to its last weight row, when no accumulation is pending
  a_form_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_forming ##1 !o_forming |-> form_count_r == FORM_CYCLES - 2);
  a_floor_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_SETUP |-> floor_r != '0);
`endif

endmodule
