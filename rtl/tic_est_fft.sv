module tic_est_fft
  import tic_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_cap_we,
    input  logic      [EST_WORDS_LOG2-1:0]          i_cap_addr,
    input  logic      [         LANES-1:0][S_W-1:0] i_cap_data,
    input  logic                                    i_start,
    output logic                                    o_busy,
    output logic                                    o_bin_valid,
    output logic      [ EST_BIN_IDX_W-1:0]          o_bin_idx,
    output est_cplx_t                               o_bin_lo,
    output est_cplx_t                               o_bin_hi,
    output logic      [     EST_EXP_W-1:0]          o_bin_exp
);

  localparam int STAGES = 8;
  localparam int POINTS = 256;
  localparam int HALF = POINTS / 2;
  localparam int BUF_DEPTH = HALF;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int BUF_W = 2 * $bits(est_cplx_t);
  localparam int STAGE_W = 4;
  localparam int GROUP_W = 7;
  localparam int SLOT_W = 4;
  localparam int CAP_POINTS = LANES / 2;
  localparam int CAP_W = LANES * S_W;
  localparam int INDEX_W = BUF_ADDR_W;
  localparam int CAP_GROUPS = (1 << EST_WORDS_LOG2) / 2;

  // the first stage reads a word of sixteen samples from each half of the capture
  // buffer and runs its eight butterflies over nine slots, once without the
  // butterflies to find the range of x; the later stages and the split stage
  // read two words of two points for two butterflies
  localparam logic [SLOT_W-1:0] CAP_LAST_SLOT = SLOT_W'(CAP_POINTS);
  localparam logic [GROUP_W-1:0] CAP_LAST_GROUP = GROUP_W'(CAP_GROUPS - 1);
  localparam logic [GROUP_W-1:0] STAGE_LAST_GROUP = GROUP_W'(HALF / 2 - 1);
  localparam logic [GROUP_W-1:0] SPLIT_LAST_GROUP = GROUP_W'(HALF / 2);
  localparam logic [STAGE_W-1:0] SPLIT_STAGE = STAGE_W'(STAGES);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CAPTURE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic [SLOT_W-1:0]  slot;
  } cursor_t;

  function automatic logic [BUF_ADDR_W-1:0] bitrev(input logic [BUF_ADDR_W-1:0] value);
    for (int b = 0; b < BUF_ADDR_W; b++) begin
      bitrev[b] = value[BUF_ADDR_W-1-b];
    end
  endfunction

  function automatic logic [1:0] stage_shift(input logic above13, input logic above14);
    return above14 ? 2'd2 : above13 ? 2'd1 : 2'd0;
  endfunction

  // capture buffer
  logic                               cap_rd_en;
  logic [EST_WORDS_LOG2-1:0]          cap_rd_addr;
  logic [         LANES-1:0][S_W-1:0] cap_rdata;
  logic                               cap_pending;

  tic_est_fft_cap u_cap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cap_we  (i_cap_we),
      .i_cap_addr(i_cap_addr),
      .i_cap_data(i_cap_data),
      .i_rd_en   (cap_rd_en),
      .i_rd_addr (cap_rd_addr),
      .o_rd_data (cap_rdata),
      .o_pending (cap_pending)
  );

  // sequencer
  state_e                        state_r;
  logic      [      STAGE_W-1:0] stage_r;
  logic      [      GROUP_W-1:0] group_r;
  logic      [       SLOT_W-1:0] slot_r;
  logic      [              1:0] sg_r;
  logic      [    EST_EXP_W-1:0] exp_r;
  logic                          range_r;
  logic                          above13_r;
  logic                          above14_r;
  logic                          first_stage;
  logic                          split_stage;
  logic      [       SLOT_W-1:0] last_slot;
  logic      [      GROUP_W-1:0] last_group;
  logic                          cursor_end;
  logic                          pipe_empty;
  logic      [              1:0] next_sg;

  logic                          win_busy;
  logic                          win_valid;
  logic                          x_above13;
  logic                          x_above14;
  logic                          bf_busy;
  logic                          bf_valid;
  logic                          bf_split;
  logic      [EST_BIN_IDX_W-1:0] bf_tag;
  est_cplx_t                     bf_lo;
  est_cplx_t                     bf_hi;
  logic                          bf_above13;
  logic                          bf_above14;

  cursor_t                       cur1_r;
  cursor_t                       cur2_r;

  assign first_stage = (stage_r == '0);
  assign split_stage = (stage_r == SPLIT_STAGE);
  assign last_slot = first_stage ? CAP_LAST_SLOT : SLOT_W'(1);
  assign last_group = first_stage ? CAP_LAST_GROUP :
                      split_stage ? SPLIT_LAST_GROUP : STAGE_LAST_GROUP;
  assign cursor_end = (slot_r == last_slot) && (group_r == last_group);
  assign pipe_empty = !cur1_r.valid && !cur2_r.valid && !win_busy && !bf_busy;
  assign next_sg = stage_shift(above13_r, above14_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      stage_r   <= '0;
      group_r   <= '0;
      slot_r    <= '0;
      sg_r      <= '0;
      exp_r     <= '0;
      range_r   <= 1'b0;
      above13_r <= 1'b0;
      above14_r <= 1'b0;
    end else begin
      if (bf_valid && !bf_split) begin
        above13_r <= above13_r || bf_above13;
        above14_r <= above14_r || bf_above14;
      end
      if (win_valid && range_r) begin
        above13_r <= above13_r || x_above13;
        above14_r <= above14_r || x_above14;
      end
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (!cap_pending) begin
            state_r   <= ST_RUN;
            stage_r   <= '0;
            group_r   <= '0;
            slot_r    <= '0;
            range_r   <= 1'b1;
            above13_r <= 1'b0;
            above14_r <= 1'b0;
          end
        end
        ST_RUN: begin
          if (cursor_end) begin
            state_r <= ST_DRAIN;
          end else if (slot_r == last_slot) begin
            slot_r  <= '0;
            group_r <= group_r + 1'b1;
          end else begin
            slot_r <= slot_r + 1'b1;
          end
        end
        default: begin
          if (pipe_empty) begin
            if (range_r) begin
              state_r   <= ST_RUN;
              range_r   <= 1'b0;
              group_r   <= '0;
              slot_r    <= '0;
              sg_r      <= next_sg;
              exp_r     <= EST_EXP_W'(next_sg);
              above13_r <= 1'b0;
              above14_r <= 1'b0;
            end else if (split_stage) begin
              state_r <= ST_IDLE;
            end else begin
              state_r   <= ST_RUN;
              stage_r   <= stage_r + 1'b1;
              group_r   <= '0;
              slot_r    <= '0;
              sg_r      <= next_sg;
              exp_r     <= exp_r + EST_EXP_W'(next_sg);
              above13_r <= 1'b0;
              above14_r <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // reads
  logic                  buf_rd_en;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;

  always_comb begin
    cap_rd_en   = (state_r == ST_RUN) && first_stage;
    cap_rd_addr = {slot_r != '0, group_r[EST_WORDS_LOG2-2:0]};
    buf_rd_en   = (state_r == ST_RUN) && !first_stage;
    if (split_stage) begin
      buf_rd_addr = (slot_r == '0) ? bitrev(group_r) : bitrev(-group_r);
    end else begin
      buf_rd_addr = {slot_r[0], group_r[BUF_ADDR_W-2:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur1_r.valid <= 1'b0;
      cur2_r.valid <= 1'b0;
    end else begin
      cur1_r.valid <= (state_r == ST_RUN);
      cur2_r.valid <= cur1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cur1_r.group <= group_r;
    cur1_r.slot  <= slot_r;
    cur2_r.group <= cur1_r.group;
    cur2_r.slot  <= cur1_r.slot;
  end

  // stage buffers, stage t writes buffer t mod 2 and reads the other
  logic [     BUF_W-1:0] buf_rdata [2];
  logic [     BUF_W-1:0] src_rdata;
  logic                  wr_en;
  logic [BUF_ADDR_W-1:0] wr_addr;
  logic [           1:0] buf_en;
  logic [           1:0] buf_we;
  logic [BUF_ADDR_W-1:0] buf_addr  [2];

  assign wr_en = bf_valid && !bf_split;
  assign wr_addr = bf_tag[BUF_ADDR_W-1:0];
  assign src_rdata = stage_r[0] ? buf_rdata[0] : buf_rdata[1];

  for (genvar k = 0; k < 2; k++) begin : g_buf
    assign buf_we[k]   = wr_en && (stage_r[0] == 1'(k));
    assign buf_en[k]   = buf_we[k] || (buf_rd_en && (stage_r[0] != 1'(k)));
    assign buf_addr[k] = buf_we[k] ? wr_addr : buf_rd_addr;

    tic_ram_sp #(
        .DEPTH(BUF_DEPTH),
        .WIDTH(BUF_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (buf_en[k]),
        .i_we   (buf_we[k]),
        .i_addr (buf_addr[k]),
        .i_wdata({bf_hi, bf_lo}),
        .o_rdata(buf_rdata[k])
    );
  end

  // operand words
  logic      [CAP_W-1:0] first_r;
  logic      [BUF_W-1:0] second_r;
  est_cplx_t             src_lo;
  est_cplx_t             src_hi;
  est_cplx_t             first_lo;
  est_cplx_t             first_hi;
  est_cplx_t             second_lo;
  est_cplx_t             second_hi;

  always_ff @(posedge i_clk) begin
    if (cur1_r.valid && cur1_r.slot == '0) begin
      first_r <= first_stage ? cap_rdata : CAP_W'(src_rdata);
    end
    if (cur2_r.valid && cur2_r.slot == '0) begin
      second_r <= src_rdata;
    end
  end

  assign src_lo    = src_rdata[$bits(est_cplx_t)-1:0];
  assign src_hi    = src_rdata[BUF_W-1:$bits(est_cplx_t)];
  assign first_lo  = first_r[$bits(est_cplx_t)-1:0];
  assign first_hi  = first_r[BUF_W-1:$bits(est_cplx_t)];
  assign second_lo = second_r[$bits(est_cplx_t)-1:0];
  assign second_hi = second_r[BUF_W-1:$bits(est_cplx_t)];

  // butterfly issue, two cycles behind the reads
  logic                                       issue_valid;
  logic                                       win_in_valid;
  logic      [      INDEX_W-1:0]              win_index;
  logic      [              3:0][    S_W-1:0] win_s;
  logic      [      INDEX_W-1:0]              win_out_index;
  logic      [              3:0][EST_X_W-1:0] win_x;
  logic                                       bf_in_valid;
  logic      [EST_BIN_IDX_W-1:0]              bf_tw;
  logic      [EST_BIN_IDX_W-1:0]              bf_in_tag;
  est_cplx_t                                  bf_a;
  est_cplx_t                                  bf_b;
  logic      [   BUF_ADDR_W-1:0]              index;
  logic      [   BUF_ADDR_W-1:0]              tw_mask;
  logic                                       second_slot;
  logic      [      GROUP_W-1:0]              group;
  logic      [              2:0]              lane_pair;
  logic      [EST_BIN_IDX_W-1:0]              q;

  always_comb begin
    group       = cur2_r.group;
    second_slot = cur2_r.slot[0];
    lane_pair   = cur2_r.slot[2:0];
    tw_mask     = BUF_ADDR_W'({BUF_ADDR_W{1'b1}} << stage_r);
    issue_valid = cur2_r.valid;
    q           = '0;
    index       = {group[BUF_ADDR_W-2:0], second_slot};
    bf_a        = second_slot ? first_hi : first_lo;
    bf_b        = second_slot ? second_hi : src_lo;
    if (split_stage && group != '0) begin
      issue_valid = cur2_r.valid && !(second_slot && group == SPLIT_LAST_GROUP);
      index = '0;
      bf_a = second_slot ? second_lo : first_lo;
      bf_b = second_slot ? first_hi : src_hi;
      q = second_slot ? EST_BIN_IDX_W'(HALF) - EST_BIN_IDX_W'(group) : EST_BIN_IDX_W'(group);
    end else if (split_stage) begin
      q = second_slot ? EST_BIN_IDX_W'(HALF) : '0;
    end
    if (split_stage) begin
      bf_tw     = q;
      bf_in_tag = q;
    end else begin
      bf_tw     = {index & tw_mask, 1'b0};
      bf_in_tag = EST_BIN_IDX_W'(index);
    end
    bf_in_valid = !first_stage && issue_valid;

    // the first stage windows its samples on the way in
    win_in_valid = first_stage && cur2_r.valid && (cur2_r.slot < CAP_LAST_SLOT);
    win_index = {group[EST_WORDS_LOG2-2:0], lane_pair};
    win_s[0] = first_r[2*S_W*lane_pair+:S_W];
    win_s[1] = first_r[(2*lane_pair+1)*S_W+:S_W];
    win_s[2] = cap_rdata[2*lane_pair];
    win_s[3] = cap_rdata[2*lane_pair+1];
    if (first_stage) begin
      bf_in_valid = win_valid && !range_r;
      bf_tw       = {win_out_index, 1'b0};
      bf_in_tag   = EST_BIN_IDX_W'(win_out_index);
      bf_a        = {win_x[1], win_x[0]};
      bf_b        = {win_x[3], win_x[2]};
    end
  end

  tic_est_fft_win #(
      .INFO_W(INDEX_W)
  ) u_win (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_in_valid),
      .i_info (win_index),
      .i_index(win_index),
      .i_s    (win_s),
      .o_busy (win_busy),
      .o_valid(win_valid),
      .o_info (win_out_index),
      .o_x    (win_x)
  );

  // range of x for the first stage shift
  always_comb begin
    x_above13 = 1'b0;
    x_above14 = 1'b0;
    for (int k = 0; k < 4; k++) begin
      x_above13 |= (win_x[k][EST_X_W-1:13] != '0) && (win_x[k][EST_X_W-1:13] != '1);
      x_above14 |= (win_x[k][EST_X_W-1:14] != '0) && (win_x[k][EST_X_W-1:14] != '1);
    end
  end

  tic_est_fft_bfly u_bfly (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (bf_in_valid),
      .i_split  (split_stage),
      .i_sg     (sg_r),
      .i_tw     (bf_tw),
      .i_tag    (bf_in_tag),
      .i_a      (bf_a),
      .i_b      (bf_b),
      .o_busy   (bf_busy),
      .o_valid  (bf_valid),
      .o_split  (bf_split),
      .o_tag    (bf_tag),
      .o_lo     (bf_lo),
      .o_hi     (bf_hi),
      .o_above13(bf_above13),
      .o_above14(bf_above14)
  );

  // bins
  assign o_busy      = (state_r != ST_IDLE);
  assign o_bin_valid = bf_valid && bf_split;
  assign o_bin_idx   = bf_tag;
  assign o_bin_lo    = bf_lo;
  assign o_bin_hi    = (bf_tag == EST_BIN_IDX_W'(HALF)) ? '0 : bf_hi;
  assign o_bin_exp   = exp_r;

`ifndef SYNTHESIS
  logic [HALF:0] bin_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      bin_seen_r <= '0;
    end else if (o_bin_valid && int'(o_bin_idx) <= HALF) begin
      bin_seen_r[o_bin_idx] <= 1'b1;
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

  a_bin_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bin_valid |-> int'(o_bin_idx) <= HALF);

  a_bin_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bin_valid |-> !bin_seen_r[o_bin_idx]);

  a_bins_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && $fell(
      o_busy
  ) |-> &bin_seen_r);

  logic in_stage;

  assign in_stage = (state_r == ST_RUN) || (state_r == ST_DRAIN);

  a_write_in_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> in_stage);
`endif

endmodule
