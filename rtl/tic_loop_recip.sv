module tic_loop_recip #(
    parameter int REC_W = 24
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [REC_W-1:0] i_den,
    output logic             o_busy,
    output logic             o_done,
    output logic [REC_W-1:0] o_quo
);

  localparam int CNT_W = $clog2(REC_W + 1);

  logic [REC_W-1:0] den_r;
  logic [REC_W-1:0] rem_r;
  logic [REC_W-1:0] rem_nxt;
  logic [REC_W-1:0] quo_r;
  logic [CNT_W-1:0] count_r;
  logic             busy_r;
  logic             done_r;
  logic [  REC_W:0] trial;
  logic [  REC_W:0] diff;

  // restoring division of 2^(2 REC_W - 1) - 1 by a normalised denominator
  // the leading REC_W - 1 quotient bits are zero, so the remainder starts at 2^(REC_W-1) - 1
  assign trial = {rem_r, 1'b1};
  assign diff  = trial - {1'b0, den_r};

  always_comb begin
    rem_nxt = trial[REC_W-1:0];
    if (!diff[REC_W]) begin
      rem_nxt = diff[REC_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= CNT_W'(REC_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == CNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      den_r <= i_den;
      rem_r <= {1'b0, {(REC_W - 1) {1'b1}}};
      quo_r <= '0;
    end else if (busy_r) begin
      rem_r <= rem_nxt;
      quo_r <= {quo_r[REC_W-2:0], ~diff[REC_W]};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quo  = quo_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_den_normalised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_den[REC_W-1]);

  a_rem_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> rem_r < den_r);
`endif

endmodule
