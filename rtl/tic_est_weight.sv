module tic_est_weight
  import tic_pkg::*;
#(
    parameter  int NUM_CH  = 8,
    localparam int ROW_W   = EST_ROW_IDX_W,
    localparam int POS_W   = $clog2(NUM_CH),
    localparam int Q_W     = 30,
    localparam int EXP_W   = EST_EXP_W,
    localparam int FLOOR_W = 5,
    localparam int R_W     = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_q_valid,
    input  logic [  ROW_W-1:0]          i_q_row,
    input  logic [  POS_W-1:0]          i_q_pos,
    input  logic                        i_q_last,
    input  logic [    Q_W-1:0]          i_q,
    input  logic [  EXP_W-1:0]          i_q_exp,
    input  logic                        i_p_add,
    input  logic                        i_form,
    input  logic [FLOOR_W-1:0]          i_floor_log2,
    output logic                        o_forming,
    output logic                        o_r_we,
    output logic [  ROW_W-1:0]          o_r_row,
    output logic [ NUM_CH-1:0][R_W-1:0] o_r_data
);

  localparam int SPACING = 512 / NUM_CH;
  localparam int ROWS = est_rows(NUM_CH);
  localparam int ADDR_W = $clog2(ROWS);
  localparam int FIRST_ROW = EST_MASK + 1;
  localparam int LAST_ROW = SPACING / 2;
  localparam int HALF = NUM_CH / 2;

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
    ST_STEP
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
              state_r <= last_row ? ST_IDLE : ST_READ;
            end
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

  // total of the unmasked bins, one a cycle
  logic               take_r;
  logic   [POS_W-1:0] take_pos_r;
  logic   [TOT_W-1:0] total_r;
  power_t             floor_shifted;
  power_t             floor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= state_r == ST_TOTAL;
    end
  end

  always_ff @(posedge i_clk) begin
    take_pos_r <= pos_r;
    if (state_r == ST_DRAIN) begin
      total_r <= '0;
    end else if (take_r) begin
      total_r <= total_r + TOT_W'(p_rd[take_pos_r]);
    end
  end

  // F = max(1, Ptot >> (8 + FLOOR_LOG2))
  assign floor_shifted = P_W'(total_r >> FLOOR_SHIFT) >> floor_log2_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FLOOR) begin
      floor_r <= (floor_shifted == '0) ? P_W'(1) : floor_shifted;
    end
  end

  // restoring division of 2^16 F by P + F, one quotient bit a cycle
  // F < P + F unless P is 0, so the integer part is 0 and the remainder starts at F
  // P = 0 leaves the remainder at F and gives 16 ones, which is the clamp at 65535
  logic [R_W-1:0] r_row_r [  NUM_CH];
  logic [R_W-1:0] quotient[DIVIDERS];

  for (genvar d = 0; d < DIVIDERS; d++) begin : g_div
    logic   [DEN_W-1:0] den_r;
    logic   [DEN_W-1:0] rem_r;
    logic   [DEN_W-1:0] rem_nxt;
    logic   [  DEN_W:0] trial;
    logic   [DEN_W+1:0] diff;
    logic               quo_bit;
    logic   [  R_W-2:0] quo_r;
    power_t             p_elem;

    assign p_elem  = p_rd[(int'(group_r)%GROUPS)*DIVIDERS+d];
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
      if (state_r == ST_SETUP) begin
        den_r <= DEN_W'(p_elem) + DEN_W'(floor_r);
        rem_r <= DEN_W'(floor_r);
        quo_r <= '0;
      end else if (state_r == ST_STEP) begin
        rem_r <= rem_nxt;
        quo_r <= {quo_r[R_W-3:0], quo_bit};
      end
    end

    assign quotient[d] = {quo_r, quo_bit};

`ifndef SYNTHESIS
    a_rem_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_STEP |-> rem_r <= den_r);
`endif
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_STEP && last_step) begin
      for (int d = 0; d < DIVIDERS; d++) begin
        r_row_r[(int'(group_r)%GROUPS)*DIVIDERS+d] <= quotient[d];
      end
    end
  end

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
  localparam int FORM_CYCLES = 6 + BINS + (SPACING / 2 - EST_MASK) * (1 + 17 * GROUPS);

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
