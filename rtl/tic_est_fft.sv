module tic_est_fft
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_cap_we,
    input  logic      [EST_WORDS_LOG2-1:0]          i_cap_addr,
    input  logic      [         LANES-1:0][S_W-1:0] i_cap_data,
    input  logic                                    i_start,
    output logic                                    o_busy,
    output logic                                    o_row_valid,
    output logic      [ EST_ROW_IDX_W-1:0]          o_row_idx,
    output est_cplx_t [        NUM_CH-1:0]          o_row,
    output logic      [     EST_EXP_W-1:0]          o_row_exp
);

  localparam int POINT_W = $bits(est_cplx_t);
  localparam int WORD_POINTS = 8;
  localparam int WORD_W = WORD_POINTS * POINT_W;
  localparam int CHUNK_W = WORD_W / 2;
  localparam int CAP_W = LANES * S_W;
  localparam int WORD_IDX_W = EST_WORDS_LOG2;
  localparam int WORDS = 1 << WORD_IDX_W;
  localparam int ADDR_W = WORD_IDX_W + 1;
  localparam int SAMPLES = 8;
  localparam int WIN_INDEX_W = EST_WORDS_LOG2 + LANE_W - $clog2(SAMPLES);
  localparam int HALF_ROW = NUM_CH / 2;
  localparam int SPACING = 512 / NUM_CH;
  localparam int STAGES = 8;
  localparam int STAGE_W = $clog2(STAGES);
  localparam int BFLY_IDX_W = EST_BIN_IDX_W - 1;
  localparam int PASS_W = 4;
  localparam int TAU_W = 7;
  localparam int SPLIT_PASS = STAGES + 1;

  // pass schedule, reads at even cycles of a pass and writes at odd ones
  localparam int WIN_LATENCY = 3;
  localparam int BFLY_LATENCY = 5;
  localparam int READ_CYCLES = 2 * WORDS;
  localparam int WIN_ISSUE = 1;
  localparam int PAIR_ISSUE = 3;
  localparam int STAGE_GROUPS = WORDS / 2;
  localparam int SPLIT_GROUPS = WORDS / 2 + 1;
  localparam int SPLIT_LAST_SLOTS = (NUM_CH == 16) ? 4 : 2;
  localparam logic [TAU_W-1:0] WINDOW_LAST = TAU_W'(READ_CYCLES + WIN_ISSUE + WIN_LATENCY - 1);
  localparam logic [TAU_W-1:0] STAGE_LAST =
      TAU_W'(4 * STAGE_GROUPS + PAIR_ISSUE + BFLY_LATENCY - 1);
  localparam logic [TAU_W-1:0] SPLIT_LAST =
      TAU_W'(4 * (SPLIT_GROUPS - 1) + PAIR_ISSUE + SPLIT_LAST_SLOTS + BFLY_LATENCY);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_RUN
  } state_e;

  // close marks the second half of a word, or the last entries of a row
  typedef struct packed {
    logic                     close;
    logic [EST_ROW_IDX_W-1:0] index;
    logic [1:0]               pair;
  } tag_t;

  typedef struct packed {
    logic                  close;
    logic [WORD_IDX_W-1:0] word;
  } win_tag_t;

  function automatic logic [1:0] stage_shift(input logic above13, input logic above14);
    return above14 ? 2'd2 : above13 ? 2'd1 : 2'd0;
  endfunction

  function automatic logic [WORD_IDX_W-1:0] bitrev(input logic [WORD_IDX_W-1:0] value);
    for (int b = 0; b < WORD_IDX_W; b++) begin
      bitrev[b] = value[WORD_IDX_W-1-b];
    end
  endfunction

  function automatic est_cplx_t point(input logic [WORD_W-1:0] word, input logic [2:0] index);
    return word[POINT_W*index+:POINT_W];
  endfunction

  if (NUM_CH != 4 && NUM_CH != 8 && NUM_CH != 16) begin : g_bad_num_ch
    $fatal(1, "tic_est_fft supports NUM_CH 4, 8 and 16, not %0d", NUM_CH);
  end

  // sequencer
  state_e                 state_r;
  logic   [   PASS_W-1:0] pass_r;
  logic   [    TAU_W-1:0] tau_r;
  logic   [          1:0] sg_r;
  logic   [EST_EXP_W-1:0] exp_r;
  logic                   above13_r;
  logic                   above14_r;
  logic                   running;
  logic                   window_pass;
  logic                   split_pass;
  logic                   stage_pass;
  logic   [    TAU_W-1:0] pass_last;
  logic                   pass_end;
  logic   [          1:0] next_sg;

  logic                   out_valid;
  logic                   out_above13;
  logic                   out_above14;

  assign running     = (state_r == ST_RUN);
  assign window_pass = (pass_r == '0);
  assign split_pass  = (pass_r == PASS_W'(SPLIT_PASS));
  assign stage_pass  = !window_pass && !split_pass;
  assign pass_last   = window_pass ? WINDOW_LAST : split_pass ? SPLIT_LAST : STAGE_LAST;
  assign pass_end    = running && (tau_r == pass_last);
  assign next_sg     = stage_shift(above13_r, above14_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      pass_r    <= '0;
      tau_r     <= '0;
      sg_r      <= '0;
      exp_r     <= '0;
      above13_r <= 1'b0;
      above14_r <= 1'b0;
    end else begin
      if (out_valid) begin
        above13_r <= above13_r || out_above13;
        above14_r <= above14_r || out_above14;
      end

      // the shift of a stage comes from the range of everything the pass before wrote
      if (running && tau_r == '0) begin
        above13_r <= 1'b0;
        above14_r <= 1'b0;
        if (window_pass) begin
          sg_r  <= '0;
          exp_r <= '0;
        end else begin
          sg_r  <= next_sg;
          exp_r <= exp_r + EST_EXP_W'(next_sg);
        end
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          state_r <= ST_RUN;
          pass_r  <= '0;
          tau_r   <= '0;
        end
        default: begin
          if (pass_end) begin
            tau_r <= '0;
            if (split_pass) begin
              state_r <= ST_IDLE;
            end else begin
              pass_r <= pass_r + 1'b1;
            end
          end else begin
            tau_r <= tau_r + 1'b1;
          end
        end
      endcase
    end
  end

  // reads: the window pass reads capture word w at 2 w, stage group k reads words
  // k and k + 16 at 4 k and 4 k + 2, split group g reads the words that hold Z[q]
  // for q = g and q = -g mod 32
  logic                  rd_en;
  logic [    ADDR_W-1:0] rd_addr;
  logic [WORD_IDX_W-1:0] rd_group;

  assign rd_group = tau_r[WORD_IDX_W+1:2];

  always_comb begin
    rd_en   = 1'b0;
    rd_addr = '0;
    if (running && !tau_r[0]) begin
      if (window_pass) begin
        rd_en   = (int'(tau_r) < READ_CYCLES);
        rd_addr = {1'b0, tau_r[WORD_IDX_W:1]};
      end else if (stage_pass) begin
        rd_en   = (int'(tau_r) < READ_CYCLES);
        rd_addr = {pass_r[0], tau_r[1], tau_r[WORD_IDX_W:2]};
      end else begin
        rd_en   = (int'(tau_r) < 4 * SPLIT_GROUPS);
        rd_addr = {1'b1, bitrev(tau_r[1] ? WORD_IDX_W'(-rd_group) : rd_group)};
      end
    end
  end

  // capture and working memory
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WORD_W-1:0] wr_data;
  logic [WORD_W-1:0] ram_rdata;

  tic_est_fft_cap #(
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W)
  ) u_cap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cap_we  (i_cap_we),
      .i_cap_addr(i_cap_addr),
      .i_cap_data(i_cap_data),
      .i_rd_en   (rd_en),
      .i_rd_addr (rd_addr),
      .i_wr_en   (wr_en),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .o_rd_data (ram_rdata)
  );

  // operand words; the second word of a group is taken from the read port for the
  // first two issues and from second_word_r, latched while the port still holds it,
  // for the last two
  logic [WORD_W-1:0] first_word_r;
  logic [WORD_W-1:0] second_word_r;
  logic [WORD_W-1:0] second_word;

  always_ff @(posedge i_clk) begin
    if (running && tau_r[1:0] == 2'd2) begin
      first_word_r <= ram_rdata;
    end
    if (running && tau_r[1:0] == 2'd0) begin
      second_word_r <= ram_rdata;
    end
  end

  // window issue
  logic     [      TAU_W-1:0]              win_tau;
  logic                                    win_in_valid;
  win_tag_t                                win_in_tag;
  logic     [WIN_INDEX_W-1:0]              win_index;
  logic     [    SAMPLES-1:0][    S_W-1:0] win_s;
  logic     [      LANES-1:0][    S_W-1:0] cap_word;
  logic                                    win_valid;
  win_tag_t                                win_tag;
  logic     [    SAMPLES-1:0][EST_X_W-1:0] win_x;

  assign win_tau  = tau_r - TAU_W'(WIN_ISSUE);
  assign cap_word = ram_rdata[CAP_W-1:0];

  always_comb begin
    win_in_valid     = running && window_pass && (tau_r >= TAU_W'(WIN_ISSUE))
                     && (int'(win_tau) < READ_CYCLES);
    win_index = win_tau[WIN_INDEX_W-1:0];
    win_in_tag.close = win_tau[0];
    win_in_tag.word = win_tau[WORD_IDX_W:1];
    for (int k = 0; k < SAMPLES; k++) begin
      win_s[k] = cap_word[SAMPLES*int'(win_tau[0])+k];
    end
  end

  tic_est_fft_win #(
      .INFO_W ($bits(win_tag_t)),
      .SAMPLES(SAMPLES)
  ) u_win (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_in_valid),
      .i_info (win_in_tag),
      .i_index(win_index),
      .i_s    (win_s),
      .o_valid(win_valid),
      .o_info (win_tag),
      .o_x    (win_x)
  );

  // butterfly issue, two per cycle from cycle 3 of a pass
  logic [TAU_W-1:0] issue_tau;
  logic [WORD_IDX_W-2:0] issue_group;
  logic [1:0] slot;
  logic [STAGE_W-1:0] stage;

  assign issue_tau   = tau_r - TAU_W'(PAIR_ISSUE);
  assign issue_group = issue_tau[WORD_IDX_W:2];
  assign slot        = issue_tau[1:0];
  assign stage       = STAGE_W'(pass_r - 1'b1);
  assign second_word = slot[1] ? second_word_r : ram_rdata;

  // the split schedule of a cycle is formed one cycle ahead
  typedef struct packed {
    logic                          valid;
    logic [EST_ROW_IDX_W-1:0]      row;
    logic [1:0]                    pair;
    logic                          close;
    logic [1:0][EST_BIN_IDX_W-1:0] tw;
    logic [1:0]                    swap;
    logic [1:0][2:0]               a_pos;
    logic [1:0][2:0]               b_pos;
    logic [1:0]                    lo_conj;
    logic [1:0]                    hi_conj;
  } split_t;

  logic   [TAU_W-1:0] ahead_tau;
  split_t             sp_next;
  split_t             sp_r;

  assign ahead_tau = tau_r - TAU_W'(PAIR_ISSUE - 1);

  tic_est_fft_split #(
      .NUM_CH(NUM_CH)
  ) u_split (
      .i_group  (ahead_tau[WORD_IDX_W+1:2]),
      .i_slot   (ahead_tau[1:0]),
      .o_valid  (sp_next.valid),
      .o_row    (sp_next.row),
      .o_pair   (sp_next.pair),
      .o_close  (sp_next.close),
      .o_tw     (sp_next.tw),
      .o_swap   (sp_next.swap),
      .o_a_pos  (sp_next.a_pos),
      .o_b_pos  (sp_next.b_pos),
      .o_lo_conj(sp_next.lo_conj),
      .o_hi_conj(sp_next.hi_conj)
  );

  always_ff @(posedge i_clk) begin
    sp_r <= sp_next;
  end

  logic                                          bf_in_valid;
  tag_t                                          bf_in_tag;
  logic      [           1:0][EST_BIN_IDX_W-1:0] bf_tw;
  est_cplx_t [           1:0]                    bf_a;
  est_cplx_t [           1:0]                    bf_b;
  logic      [           1:0]                    bf_lo_conj;
  logic      [           1:0]                    bf_hi_conj;
  logic      [BFLY_IDX_W-1:0]                    butterfly;
  logic      [BFLY_IDX_W-1:0]                    tw_mask;

  always_comb begin
    bf_in_valid = 1'b0;
    tw_mask     = BFLY_IDX_W'({BFLY_IDX_W{1'b1}} << stage);
    butterfly   = '0;
    bf_in_tag   = '0;
    if (running && tau_r >= TAU_W'(PAIR_ISSUE)) begin
      if (stage_pass) begin
        bf_in_valid = (int'(issue_tau) < 4 * STAGE_GROUPS);
      end else if (split_pass) begin
        bf_in_valid = (int'(issue_tau) < 4 * SPLIT_GROUPS) && sp_r.valid;
      end
    end
    if (split_pass) begin
      bf_in_tag.close = sp_r.close;
      bf_in_tag.index = sp_r.row;
      bf_in_tag.pair  = sp_r.pair;
    end else begin
      bf_in_tag.close = slot[0];
      bf_in_tag.index = EST_ROW_IDX_W'({issue_group, slot[1]});
    end
    for (int b = 0; b < 2; b++) begin
      if (split_pass) begin
        bf_a[b]       = point(sp_r.swap[b] ? second_word : first_word_r, sp_r.a_pos[b]);
        bf_b[b]       = point(sp_r.swap[b] ? first_word_r : second_word, sp_r.b_pos[b]);
        bf_tw[b]      = sp_r.tw[b];
        bf_lo_conj[b] = sp_r.lo_conj[b];
        bf_hi_conj[b] = sp_r.hi_conj[b];
      end else begin
        // butterfly i = 8 k + 2 s + b with twiddle W(2 e), e = (i >> t) << t
        butterfly     = {issue_group, slot, 1'(b)};
        bf_a[b]       = point(first_word_r, {slot, 1'(b)});
        bf_b[b]       = point(second_word, {slot, 1'(b)});
        bf_tw[b]      = {butterfly & tw_mask, 1'b0};
        bf_lo_conj[b] = 1'b0;
        bf_hi_conj[b] = 1'b0;
      end
    end
  end

  logic      [1:0] bf_valid;
  logic      [1:0] bf_split;
  tag_t            bf_tag;
  logic            bf_tag_unused;
  est_cplx_t [1:0] bf_lo;
  est_cplx_t [1:0] bf_hi;
  logic      [1:0] bf_above13;
  logic      [1:0] bf_above14;

  tic_est_fft_bfly #(
      .TAG_W($bits(tag_t))
  ) u_bfly0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (bf_in_valid),
      .i_split  (split_pass),
      .i_lo_conj(bf_lo_conj[0]),
      .i_hi_conj(bf_hi_conj[0]),
      .i_sg     (sg_r),
      .i_tw     (bf_tw[0]),
      .i_tag    (bf_in_tag),
      .i_a      (bf_a[0]),
      .i_b      (bf_b[0]),
      .o_valid  (bf_valid[0]),
      .o_split  (bf_split[0]),
      .o_tag    (bf_tag),
      .o_lo     (bf_lo[0]),
      .o_hi     (bf_hi[0]),
      .o_above13(bf_above13[0]),
      .o_above14(bf_above14[0])
  );

  tic_est_fft_bfly #(
      .TAG_W(1)
  ) u_bfly1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (bf_in_valid),
      .i_split  (split_pass),
      .i_lo_conj(bf_lo_conj[1]),
      .i_hi_conj(bf_hi_conj[1]),
      .i_sg     (sg_r),
      .i_tw     (bf_tw[1]),
      .i_tag    (1'b0),
      .i_a      (bf_a[1]),
      .i_b      (bf_b[1]),
      .o_valid  (bf_valid[1]),
      .o_split  (bf_split[1]),
      .o_tag    (bf_tag_unused),
      .o_lo     (bf_lo[1]),
      .o_hi     (bf_hi[1]),
      .o_above13(bf_above13[1]),
      .o_above14(bf_above14[1])
  );

  // pass outputs, two halves of a word in consecutive cycles; the range of x and of
  // the stage outputs sets the shift of the next stage
  logic                  stage_out;
  logic                  out_close;
  logic [WORD_IDX_W-1:0] out_word;
  logic [   CHUNK_W-1:0] out_chunk;
  logic [   CHUNK_W-1:0] prev_chunk_r;

  // the second butterfly runs in step with the first
  logic                  unused_pair;

  assign unused_pair = bf_valid[1] ^ bf_split[1] ^ bf_tag_unused;
  assign stage_out   = bf_valid[0] && !bf_split[0];

  always_comb begin
    out_valid   = win_valid || stage_out;
    out_close   = win_valid ? win_tag.close : bf_tag.close;
    out_word    = win_valid ? win_tag.word : bf_tag.index[WORD_IDX_W-1:0];
    out_chunk   = win_valid ? CHUNK_W'(win_x) : {bf_hi[1], bf_lo[1], bf_hi[0], bf_lo[0]};
    out_above13 = |bf_above13;
    out_above14 = |bf_above14;
    if (win_valid) begin
      out_above13 = 1'b0;
      out_above14 = 1'b0;
      for (int k = 0; k < SAMPLES; k++) begin
        out_above13 |= (win_x[k][EST_X_W-1:13] != '0) && (win_x[k][EST_X_W-1:13] != '1);
        out_above14 |= (win_x[k][EST_X_W-1:14] != '0) && (win_x[k][EST_X_W-1:14] != '1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid) begin
      prev_chunk_r <= out_chunk;
    end
  end

  assign wr_en   = out_valid && out_close;
  assign wr_addr = {!pass_r[0], out_word};
  assign wr_data = {out_chunk, prev_chunk_r};

  // rows
  logic                          row_valid_r;
  logic      [EST_ROW_IDX_W-1:0] row_idx_r;
  est_cplx_t [       NUM_CH-1:0] row_r;
  logic                          row_out;

  assign row_out = bf_valid[0] && bf_split[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= row_out && bf_tag.close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_out) begin
      row_idx_r <= bf_tag.index;
      for (int j = 0; j < HALF_ROW; j++) begin
        if (j / 2 == int'(bf_tag.pair)) begin
          row_r[j]          <= bf_lo[j%2];
          row_r[HALF_ROW+j] <= bf_hi[j%2];
        end
      end
    end
  end

  assign o_busy      = (state_r != ST_IDLE);
  assign o_row_valid = row_valid_r;
  assign o_row_idx   = row_idx_r;
  assign o_row       = row_r;
  assign o_row_exp   = exp_r;

`ifndef SYNTHESIS
  logic [(1<<EST_ROW_IDX_W)-1:0] row_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      row_seen_r <= '0;
    end else if (o_row_valid && int'(o_row_idx) <= SPACING / 2) begin
      row_seen_r[o_row_idx] <= 1'b1;
    end
  end

  // a busy flag that falls out of reset ends no run
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= i_rst_n;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_we |-> !o_busy);

  a_row_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid |-> int'(o_row_idx) <= SPACING / 2);

  a_row_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_valid |-> !row_seen_r[o_row_idx]);

  a_rows_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && $fell(
      o_busy
  ) |-> &row_seen_r[SPACING/2:0]);

  a_last_row_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_end && split_pass |-> o_row_valid);

  a_no_port_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_en && wr_en));

  // the outputs of a pass are all out before the next pass starts
  a_pass_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running && tau_r < TAU_W'(WIN_ISSUE + WIN_LATENCY) |-> !out_valid && !row_out);

  a_write_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> running && !split_pass);

  a_split_only_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_out |-> split_pass);
`endif

endmodule
