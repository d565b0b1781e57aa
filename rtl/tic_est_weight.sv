module tic_est_weight
  import tic_pkg::*;
#(
    parameter  int NUM_CH  = 8,
    localparam int BIN_W   = 8,
    localparam int Q_W     = 30,
    localparam int EXP_W   = 5,
    localparam int FLOOR_W = 5,
    localparam int R_W     = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_q_valid,
    input  logic [  BIN_W-1:0] i_q_idx,
    input  logic [    Q_W-1:0] i_q,
    input  logic [  EXP_W-1:0] i_q_exp,
    input  logic               i_p_add,
    input  logic               i_form,
    input  logic [FLOOR_W-1:0] i_floor_log2,
    output logic               o_forming,
    output logic               o_r_we,
    output logic [  BIN_W-1:0] o_r_idx,
    output logic [    R_W-1:0] o_r_data
);

  localparam int BINS = 1 << BIN_W;
  localparam int LAST_BIN = BINS - 1;
  localparam int SPACING = 2 * BINS / NUM_CH;
  localparam int SPACING_W = $clog2(SPACING);

  // power statistic and its total over the bins
  localparam int P_W = 48;
  localparam int TOT_W = P_W + BIN_W;
  localparam logic [P_W-1:0] P_MAX = '1;

  // q << 2E before the 16-bit drop, E at most 18
  localparam int EXP_MAX = 18;
  localparam int Q_DROP = 16;
  localparam int TERM_W = Q_W + 2 * EXP_MAX;
  localparam int TERM_KEEP_W = TERM_W - Q_DROP;

  // floor and divider
  localparam int FLOOR_SHIFT = 8;
  localparam int DEN_W = P_W + 1;
  localparam int STEP_W = $clog2(R_W);

  if (NUM_CH != 4 && NUM_CH != 8 && NUM_CH != 16) begin : g_bad_num_ch
    $error("NUM_CH must be 4, 8 or 16");
  end

  typedef enum logic [3:0] {
    ST_CLEAR,
    ST_IDLE,
    ST_DRAIN,
    ST_SUM,
    ST_TOTAL,
    ST_READ,
    ST_LOAD,
    ST_DEN,
    ST_DIVIDE
  } state_e;

  function automatic logic masked(input logic [SPACING_W-1:0] offset);
    return offset <= SPACING_W'(EST_MASK) || offset >= SPACING_W'(SPACING - EST_MASK);
  endfunction

  state_e                   state_r;
  state_e                   state_nxt;
  logic   [      BIN_W-1:0] bin_r;
  logic   [      BIN_W-1:0] bin_nxt;
  logic   [    FLOOR_W-1:0] floor_log2_r;
  logic                     last_bin;

  // ram port
  logic                     ram_en;
  logic                     ram_we;
  logic   [      BIN_W-1:0] ram_addr;
  logic   [        P_W-1:0] ram_wdata;
  logic   [        P_W-1:0] ram_rdata;
  logic   [        P_W-1:0] p_r;

  // accumulation
  logic                     acc_read;
  logic   [TERM_KEEP_W-1:0] term_keep;
  logic   [        P_W-1:0] term_r;
  logic                     acc_fetch_r;
  logic                     acc_add_r;
  logic   [      BIN_W-1:0] acc_idx_fetch_r;
  logic   [      BIN_W-1:0] acc_idx_add_r;
  logic   [          P_W:0] acc_sum;
  logic                     wb_pend_r;
  logic                     wb_write;
  logic   [      BIN_W-1:0] wb_idx_r;
  logic   [        P_W-1:0] wb_data_r;
  logic                     acc_busy;

  // total and floor
  logic                     take_fetch_r;
  logic                     take_add_r;
  logic   [      TOT_W-1:0] total_r;
  logic   [        P_W-1:0] floor_shifted;
  logic   [        P_W-1:0] floor_r;

  // divider
  logic   [      DEN_W-1:0] den_r;
  logic   [      DEN_W-1:0] rem_r;
  logic   [      DEN_W-1:0] rem_nxt;
  logic   [        DEN_W:0] trial;
  logic   [      DEN_W+1:0] diff;
  logic                     quo_bit;
  logic   [        R_W-2:0] quo_r;
  logic   [     STEP_W-1:0] step_r;
  logic                     last_step;

  // weight writes
  logic                     r_we_r;
  logic   [      BIN_W-1:0] r_idx_r;
  logic   [        R_W-1:0] r_data_r;

  assign last_bin  = bin_r == BIN_W'(LAST_BIN);
  assign last_step = step_r == STEP_W'(R_W - 1);

  // sequence
  // reset does not reach the ram, so P is zeroed bin by bin before the first q can arrive
  always_comb begin
    state_nxt = state_r;
    bin_nxt   = bin_r;
    unique case (state_r)
      ST_CLEAR: begin
        bin_nxt = bin_r + 1'b1;
        if (last_bin) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (i_form) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        bin_nxt = BIN_W'(1);
        if (!acc_busy) begin
          state_nxt = ST_SUM;
        end
      end
      ST_SUM: begin
        bin_nxt = bin_r + 1'b1;
        if (last_bin) begin
          state_nxt = ST_TOTAL;
        end
      end
      ST_TOTAL: begin
        bin_nxt = BIN_W'(1);
        if (!take_fetch_r && !take_add_r) begin
          state_nxt = ST_READ;
        end
      end
      ST_READ: begin
        if (masked(bin_r[SPACING_W-1:0])) begin
          bin_nxt = bin_r + 1'b1;
          if (last_bin) begin
            state_nxt = ST_IDLE;
          end
        end else begin
          state_nxt = ST_LOAD;
        end
      end
      ST_LOAD: state_nxt = ST_DEN;
      ST_DEN:  state_nxt = ST_DIVIDE;
      ST_DIVIDE: begin
        if (last_step) begin
          bin_nxt   = bin_r + 1'b1;
          state_nxt = last_bin ? ST_IDLE : ST_READ;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_CLEAR;
      bin_r   <= '0;
    end else begin
      state_r <= state_nxt;
      bin_r   <= bin_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_form) begin
      floor_log2_r <= i_floor_log2;
    end
  end

  // ram port, one access a cycle
  assign acc_read = state_r == ST_IDLE && i_q_valid && i_p_add;
  assign wb_write = wb_pend_r && !acc_read;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = bin_r;
    ram_wdata = '0;
    unique case (state_r)
      ST_CLEAR: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      ST_IDLE, ST_DRAIN: begin
        if (acc_read) begin
          ram_en   = 1'b1;
          ram_addr = i_q_idx;
        end else if (wb_pend_r) begin
          ram_en    = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = wb_idx_r;
          ram_wdata = wb_data_r;
        end
      end
      ST_SUM:  ram_en = 1'b1;
      ST_READ: begin
        ram_en = 1'b1;
        ram_we = masked(bin_r[SPACING_W-1:0]);
      end
      ST_LOAD: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      default: ;
    endcase
  end

  tic_ram_sp #(
      .DEPTH(BINS),
      .WIDTH(P_W)
  ) u_power (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // the read data holds until the next read, so it is taken every cycle
  always_ff @(posedge i_clk) begin
    p_r <= ram_rdata;
  end

  // power term, sat48u((q << 2E) >>> 16)
  assign term_keep = TERM_KEEP_W'((TERM_W'(i_q) << {i_q_exp, 1'b0}) >> Q_DROP);

  always_ff @(posedge i_clk) begin
    if (acc_read) begin
      term_r <= (|term_keep[TERM_KEEP_W-1:P_W]) ? P_MAX : term_keep[P_W-1:0];
    end
  end

  // read, take, add, then write back in the next cycle without a read
  assign acc_sum  = {1'b0, p_r} + {1'b0, term_r};
  assign acc_busy = acc_fetch_r || acc_add_r || wb_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_fetch_r <= 1'b0;
      acc_add_r   <= 1'b0;
      wb_pend_r   <= 1'b0;
    end else begin
      acc_fetch_r <= acc_read;
      acc_add_r   <= acc_fetch_r;
      wb_pend_r   <= acc_add_r || (wb_pend_r && !wb_write);
    end
  end

  always_ff @(posedge i_clk) begin
    acc_idx_fetch_r <= i_q_idx;
    acc_idx_add_r   <= acc_idx_fetch_r;
    if (acc_add_r) begin
      wb_idx_r  <= acc_idx_add_r;
      wb_data_r <= acc_sum[P_W] ? P_MAX : acc_sum[P_W-1:0];
    end
  end

  // total of the unmasked bins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_fetch_r <= 1'b0;
      take_add_r   <= 1'b0;
    end else begin
      take_fetch_r <= state_r == ST_SUM && !masked(bin_r[SPACING_W-1:0]);
      take_add_r   <= take_fetch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DRAIN) begin
      total_r <= '0;
    end else if (take_add_r) begin
      total_r <= total_r + TOT_W'(p_r);
    end
  end

  // F = max(1, Ptot >> (8 + FLOOR_LOG2))
  assign floor_shifted = P_W'(total_r >> FLOOR_SHIFT) >> floor_log2_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_TOTAL) begin
      floor_r <= (floor_shifted == '0) ? P_W'(1) : floor_shifted;
    end
  end

  // restoring division of 2^16 F by P + F, one quotient bit a cycle
  // F < P + F unless P is 0, so the integer part is 0 and the remainder starts at F
  // P = 0 leaves the remainder at F and gives 16 ones, which is the clamp at 65535
  assign trial = {rem_r, 1'b0};
  assign diff = {1'b0, trial} - {2'b0, den_r};
  assign quo_bit = !diff[DEN_W+1];

  always_comb begin
    rem_nxt = trial[DEN_W-1:0];
    if (quo_bit) begin
      rem_nxt = diff[DEN_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DEN) begin
      den_r  <= DEN_W'(p_r) + DEN_W'(floor_r);
      rem_r  <= DEN_W'(floor_r);
      quo_r  <= '0;
      step_r <= '0;
    end else if (state_r == ST_DIVIDE) begin
      rem_r  <= rem_nxt;
      quo_r  <= {quo_r[R_W-3:0], quo_bit};
      step_r <= step_r + 1'b1;
    end
  end

  // weight writes, r = 0 for a masked bin
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_we_r <= 1'b0;
    end else begin
      r_we_r <= (state_r == ST_READ && masked(bin_r[SPACING_W-1:0])) ||
          (state_r == ST_DIVIDE && last_step);
    end
  end

  always_ff @(posedge i_clk) begin
    r_idx_r <= bin_r;
    if (state_r == ST_READ) begin
      r_data_r <= '0;
    end else begin
      r_data_r <= {quo_r[R_W-2:0], quo_bit};
    end
  end

  assign o_forming = !(state_r == ST_IDLE || state_r == ST_CLEAR) || r_we_r;
  assign o_r_we = r_we_r;
  assign o_r_idx = r_idx_r;
  assign o_r_data = r_data_r;

`ifndef SYNTHESIS
  localparam int FORM_CYCLES_MAX = 6000;
  localparam int FORM_COUNT_W = $clog2(FORM_CYCLES_MAX + 1);

  logic [FORM_COUNT_W-1:0] form_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_forming) begin
      form_count_r <= '0;
    end else if (form_count_r != '1) begin
      form_count_r <= form_count_r + 1'b1;
    end
  end

  // q stream
  a_q_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_valid |=> !i_q_valid);
  a_q_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_valid |-> i_q_idx != '0);
  a_q_exp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid |-> i_q_exp <= EXP_W'(EXP_MAX));
  a_q_not_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_valid |-> state_r == ST_IDLE);

  // a bin comes once a pass, so no read meets an earlier update of the same bin in flight
  a_q_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_read |-> !(acc_fetch_r && acc_idx_fetch_r == i_q_idx)
      && !(acc_add_r && acc_idx_add_r == i_q_idx) && !(wb_pend_r && wb_idx_r == i_q_idx));
  a_wb_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_add_r |-> !wb_pend_r || wb_write);

  // forming
  a_form_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form |-> !o_forming);
  a_form_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form |-> state_r != ST_CLEAR);
  a_forming_follows_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form |=> o_forming);
  a_form_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      form_count_r < FORM_COUNT_W'(FORM_CYCLES_MAX));
  a_r_we_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_we |-> o_forming);
  a_r_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_we |-> o_r_idx != '0);
  a_r_masked_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_we && masked(
      o_r_idx[SPACING_W-1:0]
  ) |-> o_r_data == '0);

  // divider
  a_floor_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DEN |-> floor_r != '0);
  a_rem_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DIVIDE |-> rem_r <= den_r);
`endif

endmodule
