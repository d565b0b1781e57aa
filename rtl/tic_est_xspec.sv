module tic_est_xspec
  import tic_pkg::*;
#(
    parameter  int NUM_CH   = 8,
    localparam int ROW_W    = EST_ROW_IDX_W,
    localparam int POS_W    = $clog2(NUM_CH),
    localparam int EXP_W    = EST_EXP_W,
    localparam int WEIGHT_W = 16,
    localparam int Q_W      = 30
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_row_valid,
    input  logic          [   ROW_W-1:0]               i_row_idx,
    input  est_cplx_t     [  NUM_CH-1:0]               i_row,
    input  logic          [   EXP_W-1:0]               i_row_exp,
    input  logic                                       i_wr_buf,
    input  logic                                       i_start,
    input  logic                                       i_rd_buf,
    input  logic                                       i_r_we,
    input  logic          [   ROW_W-1:0]               i_r_row,
    input  logic          [  NUM_CH-1:0][WEIGHT_W-1:0] i_r_data,
    input  est_beat_ctx_t                              i_beat,
    output logic                                       o_busy,
    output logic                                       o_q_valid,
    output logic          [   ROW_W-1:0]               o_q_row,
    output logic          [   POS_W-1:0]               o_q_pos,
    output logic                                       o_q_last,
    output logic          [     Q_W-1:0]               o_q,
    output logic          [   EXP_W-1:0]               o_q_exp,
    output logic                                       o_done,
    output est_blk_sums_t [NUM_CH/2-1:0]               o_sum,
    output logic          [   EXP_W-1:0]               o_exp,
    output est_beat_blk_t                              o_beat
);

  localparam int MODES = NUM_CH / 2;
  localparam int SPACING = 512 / NUM_CH;
  localparam int OFFSET_W = $clog2(SPACING);
  localparam int ROWS = est_rows(NUM_CH);
  localparam int ADDR_W = $clog2(ROWS);
  localparam int FIRST_ROW = EST_MASK + 1;
  localparam int LAST_ROW = SPACING / 2;
  localparam int BIN_W = 2 * EST_Y_W;
  localparam int NU_W = 9;
  localparam int SPEC_W = NUM_CH * BIN_W;
  localparam int WROW_W = NUM_CH * WEIGHT_W;

  // last issue to the last block-sum update
  localparam int DRAIN_CYCLES = 6;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES);

  if (!(NUM_CH == 4 || NUM_CH == 8 || NUM_CH == 16)) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [WEIGHT_W-1:0] weight_t;

  typedef enum logic [2:0] {
    ST_CLEAR,
    ST_IDLE,
    ST_LOAD,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e               state_r;
  logic                 pass_buf_r;
  logic   [  ROW_W-1:0] row_r;
  logic                 mirror_r;
  logic   [  POS_W-1:0] pos_r;
  logic   [DRAIN_W-1:0] drain_r;
  logic                 done_r;
  logic   [ ADDR_W-1:0] clear_row_r;

  logic                 last_pos;
  logic                 last_row;
  logic                 read_next;
  logic                 rd_en;
  logic   [ ADDR_W-1:0] rd_addr;
  logic                 rd_buf;

  assign last_pos  = pos_r == POS_W'(NUM_CH - 1);
  assign last_row  = row_r == ROW_W'(LAST_ROW);
  assign read_next = state_r == ST_RUN && mirror_r && pos_r == POS_W'(NUM_CH - 2);
  assign rd_en     = (state_r == ST_IDLE && i_start) || read_next;
  assign rd_addr   = (state_r == ST_IDLE) ? ADDR_W'(FIRST_ROW) : ADDR_W'(row_r + 1'b1);
  assign rd_buf    = (state_r == ST_IDLE) ? i_rd_buf : pass_buf_r;

  // The beat row is read in the first cycle of class L - c of the first row. The reversed
  // row is loaded by then and the next row is read later, so no read data is lost.
  logic              beat_slot_r;
  logic              beat_valid_r;
  logic [ADDR_W-1:0] beat_row_r;
  logic              beat_read;
  logic              spec_rd_en;
  logic [ADDR_W-1:0] spec_rd_addr;

  assign beat_read    = beat_slot_r && beat_valid_r;
  assign spec_rd_en   = rd_en || beat_read;
  assign spec_rd_addr = beat_read ? beat_row_r : rd_addr;

  // spectrum buffers, one row a word
  logic [SPEC_W-1:0] spec_rdata[2];
  logic [SPEC_W-1:0] row_rdata;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic              wr;
    logic              rd;
    logic [ADDR_W-1:0] addr;

    assign wr   = i_row_valid && i_wr_buf == 1'(buffer);
    assign rd   = spec_rd_en && rd_buf == 1'(buffer);
    assign addr = wr ? ADDR_W'(i_row_idx) : spec_rd_addr;

    tic_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(SPEC_W)
    ) u_spectrum (
        .i_clk  (i_clk),
        .i_en   ((wr || rd) && i_rst_n),
        .i_we   (wr),
        .i_addr (addr),
        .i_wdata(i_row),
        .o_rdata(spec_rdata[buffer])
    );
  end

  assign row_rdata = spec_rdata[pass_buf_r];

  // weights, cleared row by row after reset
  logic              weight_en;
  logic              weight_we;
  logic [ADDR_W-1:0] weight_addr;
  logic [WROW_W-1:0] weight_wdata;
  logic [WROW_W-1:0] weight_rdata;

  always_comb begin
    weight_en    = rd_en;
    weight_we    = 1'b0;
    weight_addr  = rd_addr;
    weight_wdata = i_r_data;
    if (state_r == ST_CLEAR) begin
      weight_en    = 1'b1;
      weight_we    = 1'b1;
      weight_addr  = clear_row_r;
      weight_wdata = '0;
    end else if (i_r_we) begin
      weight_en   = 1'b1;
      weight_we   = 1'b1;
      weight_addr = ADDR_W'(i_r_row);
    end
  end

  tic_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(WROW_W)
  ) u_weight (
      .i_clk  (i_clk),
      .i_en   (weight_en && i_rst_n),
      .i_we   (weight_we),
      .i_addr (weight_addr),
      .i_wdata(weight_wdata),
      .o_rdata(weight_rdata)
  );

  // block exponent of each buffer
  logic [EXP_W-1:0] buf_exp_r  [2];
  logic [EXP_W-1:0] pass_exp_r;

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      buf_exp_r[i_wr_buf] <= i_row_exp;
    end
    if (state_r == ST_IDLE && i_start) begin
      pass_exp_r <= buf_exp_r[i_rd_buf];
    end
  end

  // sequence: rows FIRST_ROW .. LAST_ROW, class c then class L - c, one bin a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_CLEAR;
      pass_buf_r  <= 1'b0;
      row_r       <= '0;
      mirror_r    <= 1'b0;
      pos_r       <= '0;
      drain_r     <= '0;
      done_r      <= 1'b0;
      clear_row_r <= '0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_CLEAR: begin
          clear_row_r <= clear_row_r + 1'b1;
          if (clear_row_r == ADDR_W'(ROWS - 1)) begin
            state_r <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (i_start) begin
            state_r    <= ST_LOAD;
            pass_buf_r <= i_rd_buf;
            row_r      <= ROW_W'(FIRST_ROW);
            mirror_r   <= 1'b0;
            pos_r      <= '0;
          end
        end
        ST_LOAD: state_r <= ST_RUN;
        ST_RUN: begin
          pos_r <= pos_r + 1'b1;
          if (last_pos) begin
            if (last_row) begin
              state_r <= ST_DRAIN;
              drain_r <= DRAIN_W'(DRAIN_CYCLES - 1);
            end else if (!mirror_r) begin
              mirror_r <= 1'b1;
            end else begin
              mirror_r <= 1'b0;
              row_r    <= row_r + 1'b1;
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

  // row held in a rotating register: element 0 is bin f and element k its partner f + k L.
  // class L - c loads the same row reversed, so the read data must stay untouched until then
  bin_t    rot_bin_r   [NUM_CH];
  weight_t rot_weight_r[NUM_CH];
  logic    load_row;
  logic    load_reversed;

  assign load_row      = state_r == ST_LOAD || (state_r == ST_RUN && last_pos && mirror_r);
  assign load_reversed = state_r == ST_RUN && last_pos && !mirror_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_CH; j++) begin
      if (load_row) begin
        rot_bin_r[j]    <= row_rdata[j*BIN_W+:BIN_W];
        rot_weight_r[j] <= weight_rdata[j*WEIGHT_W+:WEIGHT_W];
      end else if (load_reversed) begin
        rot_bin_r[j]    <= row_rdata[(NUM_CH-1-j)*BIN_W+:BIN_W];
        rot_weight_r[j] <= weight_rdata[(NUM_CH-1-j)*WEIGHT_W+:WEIGHT_W];
      end else begin
        rot_bin_r[j]    <= rot_bin_r[(j+1)%NUM_CH];
        rot_weight_r[j] <= rot_weight_r[(j+1)%NUM_CH];
      end
    end
  end

  // bin of the issue, f = {j, c} or {j, L - c}, read as signed it is nu(f)
  logic                       issue;
  logic        [OFFSET_W-1:0] class_offset;
  logic signed [    NU_W-1:0] issue_nu;

  assign issue        = state_r == ST_RUN;
  assign class_offset = mirror_r ? OFFSET_W'(SPACING - int'(row_r)) : OFFSET_W'(row_r);
  assign issue_nu     = {pos_r, class_offset};

  // |Y(f)|^2, shared by the lanes
  logic signed [BIN_W-1:0] sq_re_r;
  logic signed [BIN_W-1:0] sq_im_r;
  logic        [  Q_W-1:0] q_r;
  bin_t                    bin_f;

  assign bin_f = rot_bin_r[0];

  always_ff @(posedge i_clk) begin
    sq_re_r <= $signed(bin_f[EST_Y_W-1:0]) * $signed(bin_f[EST_Y_W-1:0]);
    sq_im_r <= $signed(bin_f[BIN_W-1:EST_Y_W]) * $signed(bin_f[BIN_W-1:EST_Y_W]);
    q_r     <= Q_W'(sq_re_r + sq_im_r);
  end

  // q of the bins below 256, element of the row for P
  localparam int Q_DELAY = 2;

  logic             q_take;
  logic [POS_W-1:0] q_pos;
  logic             q_last;
  logic             q_valid_r[Q_DELAY];
  logic [ROW_W-1:0] q_row_r  [Q_DELAY];
  logic [POS_W-1:0] q_pos_r  [Q_DELAY];
  logic             q_last_r [Q_DELAY];

  assign q_take = issue && !pos_r[POS_W-1];
  assign q_pos  = mirror_r ? ~pos_r : pos_r;
  assign q_last = pos_r == POS_W'(MODES - 1) && (mirror_r || last_row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= '{default: 1'b0};
    end else begin
      q_valid_r[0] <= q_take;
      for (int s = 1; s < Q_DELAY; s++) begin
        q_valid_r[s] <= q_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    q_row_r[0]  <= row_r;
    q_pos_r[0]  <= q_pos;
    q_last_r[0] <= q_last;
    for (int s = 1; s < Q_DELAY; s++) begin
      q_row_r[s]  <= q_row_r[s-1];
      q_pos_r[s]  <= q_pos_r[s-1];
      q_last_r[s] <= q_last_r[s-1];
    end
  end

  // one lane per mode, lane k pairs f with element k
  for (genvar mode = 1; mode <= MODES; mode++) begin : g_lane
    tic_est_xspec_lane #(
        .BIN_W   (BIN_W),
        .WEIGHT_W(WEIGHT_W),
        .NU_W    (NU_W),
        .Q_W     (Q_W)
    ) u_lane (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_clear (state_r == ST_IDLE && i_start),
        .i_valid (issue),
        .i_conj  (mirror_r),
        .i_bin_f (bin_f),
        .i_bin_g (rot_bin_r[mode]),
        .i_weight(rot_weight_r[mode]),
        .i_nu    (issue_nu),
        .i_q     (q_r),
        .o_sum   (o_sum[mode-1])
    );
  end

  // beat bin b, entry j of row b mod L, or conjugated entry M - 1 - j of row L - (b mod L)
  // when b mod L is above L/2
  logic [OFFSET_W-1:0] beat_class;
  logic [   POS_W-1:0] beat_pos;
  logic                beat_upper;
  logic [   POS_W-1:0] beat_entry_r;
  logic                beat_conj_r;

  assign beat_class = i_beat.bin[OFFSET_W-1:0];
  assign beat_pos   = POS_W'(i_beat.bin >> OFFSET_W);
  assign beat_upper = int'(beat_class) > LAST_ROW;

  logic unused_beat;
  assign unused_beat = ^{i_beat.mode, i_beat.mirror, i_beat.freq, i_beat.factor};

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      beat_valid_r <= i_beat.valid;
      beat_row_r   <= beat_upper ? ADDR_W'(SPACING - int'(beat_class)) : ADDR_W'(beat_class);
      beat_entry_r <= beat_upper ? ~beat_pos : beat_pos;
      beat_conj_r  <= beat_upper;
    end
  end

  // Y(b) as stored, or zero without a valid context, which makes every beat value 0
  logic      beat_take_r;
  est_cplx_t beat_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_slot_r <= 1'b0;
      beat_take_r <= 1'b0;
    end else begin
      beat_slot_r <= load_reversed && row_r == ROW_W'(FIRST_ROW);
      beat_take_r <= beat_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take_r) begin
      beat_y_r <= beat_valid_r ? row_rdata[beat_entry_r*BIN_W+:BIN_W] : '0;
    end
  end

  // The beat products run freely on the held Y(b). They settle long before o_done and hold
  // until the next pass takes its Y(b).
  localparam int HALF_W = 16;
  localparam int P_W = EST_BEAT_P_W;
  localparam int T_W = EST_BEAT_T_W;
  localparam int P_HI_W = P_W - HALF_W;
  localparam int Q_HI_W = Q_W - HALF_W;
  localparam int MID_W = 2 * HALF_W + 2;

  function automatic logic [HALF_W-1:0] carry_of(input logic [HALF_W-1:0] a,
                                                 input logic [HALF_W-1:0] b);
    return HALF_W'((2 * HALF_W)'(a * b) >> HALF_W);
  endfunction

  logic signed [BIN_W-1:0] beat_sq_re_r;
  logic signed [BIN_W-1:0] beat_sq_im_r;
  logic signed [BIN_W-1:0] beat_cross_r;
  logic signed [  P_W-1:0] beat_part_r  [2];
  logic        [  Q_W-1:0] beat_q_r;

  always_ff @(posedge i_clk) begin
    beat_sq_re_r   <= beat_y_r.re * beat_y_r.re;
    beat_sq_im_r   <= beat_y_r.im * beat_y_r.im;
    beat_cross_r   <= beat_y_r.re * beat_y_r.im;
    beat_part_r[0] <= P_W'(beat_sq_re_r - beat_sq_im_r);
    beat_part_r[1] <= beat_conj_r ? -P_W'(beat_cross_r <<< 1) : P_W'(beat_cross_r <<< 1);
    beat_q_r       <= Q_W'(beat_sq_re_r + beat_sq_im_r);
  end

  // (part q) >>> 16 from halves split at bit 16, upper halves signed, of which the product
  // of the lower halves only gives its carry
  logic signed [       P_HI_W-1:0] part_hi   [2];
  logic        [       HALF_W-1:0] part_lo   [2];
  logic signed [         Q_HI_W:0] q_hi;
  logic signed [         HALF_W:0] q_lo;

  logic signed [  P_HI_W+Q_HI_W:0] beat_hh_r [2];
  logic signed [  P_HI_W+HALF_W:0] beat_hl_r [2];
  logic        [HALF_W+Q_HI_W-1:0] beat_lh_r [2];
  logic        [       HALF_W-1:0] beat_ll_r [2];
  logic signed [        MID_W-1:0] beat_mid_r[2];
  logic signed [          T_W-1:0] beat_t_r  [2];

  assign q_hi = {1'b0, beat_q_r[Q_W-1:HALF_W]};
  assign q_lo = {1'b0, beat_q_r[HALF_W-1:0]};

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      part_hi[p] = beat_part_r[p][P_W-1:HALF_W];
      part_lo[p] = beat_part_r[p][HALF_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      beat_hh_r[p]  <= part_hi[p] * q_hi;
      beat_hl_r[p]  <= part_hi[p] * q_lo;
      beat_lh_r[p]  <= part_lo[p] * beat_q_r[Q_W-1:HALF_W];
      beat_ll_r[p]  <= carry_of(part_lo[p], beat_q_r[HALF_W-1:0]);
      beat_mid_r[p] <= MID_W'(beat_hl_r[p]) + MID_W'(beat_lh_r[p]) + MID_W'(beat_ll_r[p]);
      beat_t_r[p]   <= (T_W'(beat_hh_r[p]) <<< HALF_W) + T_W'(beat_mid_r[p]);
    end
  end

  // (q q) >> 16 from the same halves, the cross product taken once and doubled
  localparam int TQ_W = EST_BEAT_TQ_W;
  localparam int CROSS_W = Q_HI_W + HALF_W;

  logic [2*Q_HI_W-1:0] beat_qq_hh_r;
  logic [ CROSS_W-1:0] beat_qq_hl_r;
  logic [  HALF_W-1:0] beat_qq_ll_r;
  logic [ CROSS_W+1:0] beat_qq_mid_r;
  logic [    TQ_W-1:0] beat_tq_r;

  always_ff @(posedge i_clk) begin
    beat_qq_hh_r  <= beat_q_r[Q_W-1:HALF_W] * beat_q_r[Q_W-1:HALF_W];
    beat_qq_hl_r  <= beat_q_r[Q_W-1:HALF_W] * beat_q_r[HALF_W-1:0];
    beat_qq_ll_r  <= carry_of(beat_q_r[HALF_W-1:0], beat_q_r[HALF_W-1:0]);
    beat_qq_mid_r <= {1'b0, beat_qq_hl_r, 1'b0} + (CROSS_W + 2)'(beat_qq_ll_r);
    beat_tq_r     <= (TQ_W'(beat_qq_hh_r) << HALF_W) + TQ_W'(beat_qq_mid_r);
  end

  always_comb begin
    o_beat.valid = beat_valid_r;
    o_beat.p_re  = beat_part_r[0];
    o_beat.p_im  = beat_part_r[1];
    o_beat.q     = beat_q_r;
    o_beat.t_re  = beat_t_r[0];
    o_beat.t_im  = beat_t_r[1];
    o_beat.t_q   = beat_tq_r;
  end

  assign o_busy    = state_r != ST_IDLE;
  assign o_done    = done_r;
  assign o_exp     = pass_exp_r;
  assign o_q_valid = q_valid_r[Q_DELAY-1];
  assign o_q_row   = q_row_r[Q_DELAY-1];
  assign o_q_pos   = q_pos_r[Q_DELAY-1];
  assign o_q_last  = q_last_r[Q_DELAY-1];
  assign o_q       = q_r;
  assign o_q_exp   = pass_exp_r;

`ifndef SYNTHESIS
  localparam int BINS = 512 - 5 * NUM_CH;
  localparam int PASS_CYCLES = BINS + 8;

  int   pass_count_r;
  int   issue_count_r;
  logic pass_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_count_r  <= 0;
      issue_count_r <= 0;
      pass_open_r   <= 1'b0;
    end else begin
      if (o_done) begin
        pass_open_r <= 1'b0;
      end
      if (state_r == ST_IDLE && i_start) begin
        pass_count_r  <= 0;
        issue_count_r <= 0;
        pass_open_r   <= 1'b1;
      end else begin
        pass_count_r <= pass_count_r + 1;
        if (issue) begin
          issue_count_r <= issue_count_r + 1;
        end
      end
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_weight_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_we |-> state_r == ST_IDLE && !i_start && int'(i_r_row) < ROWS);

  a_row_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> int'(i_row_idx) < ROWS);

  // the transform writes the other buffer, never the one the pass reads
  a_row_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_valid && rd_en |-> i_wr_buf != rd_buf);

  a_row_not_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_valid && o_busy && state_r != ST_CLEAR |-> i_wr_buf != pass_buf_r);

  a_issue_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> class_offset > OFFSET_W'(EST_MASK)
              && int'(class_offset) < SPACING - EST_MASK);

  a_beat_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE && i_start && i_beat.valid
    |-> int'(i_beat.bin) >= EST_BEAT_LO && int'(i_beat.bin) <= EST_BEAT_HI);

  a_beat_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_slot_r |-> state_r == ST_RUN && mirror_r && pos_r == '0 && !rd_en);

  // |Y(b)| below 19,779 keeps q in 30 bits, and the split products must give the whole ones
  logic signed [63:0] beat_whole  [2];
  logic        [63:0] beat_square;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      beat_whole[p] = (64'(beat_part_r[p]) * $signed(64'(beat_q_r))) >>> HALF_W;
    end
    beat_square = (64'(beat_q_r) * 64'(beat_q_r)) >> HALF_W;
  end

  a_beat_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> 33'(beat_sq_re_r) + 33'(beat_sq_im_r) == 33'(beat_q_r)
               && beat_t_r[0] == T_W'(beat_whole[0]) && beat_t_r[1] == T_W'(beat_whole[1])
               && 64'(beat_tq_r) == beat_square);

  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> pass_open_r && pass_count_r == PASS_CYCLES - 1 && issue_count_r == BINS);
`endif

endmodule
