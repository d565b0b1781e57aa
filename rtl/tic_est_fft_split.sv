module tic_est_fft_split
  import tic_pkg::*;
#(
    parameter int NUM_CH = 8
) (
    input  logic [EST_WORDS_LOG2-1:0]                    i_group,
    input  logic [               1:0]                    i_slot,
    output logic                                         o_valid,
    output logic [ EST_ROW_IDX_W-1:0]                    o_row,
    output logic [               1:0]                    o_pair,
    output logic                                         o_close,
    output logic [               1:0][EST_BIN_IDX_W-1:0] o_tw,
    output logic [               1:0]                    o_swap,
    output logic [               1:0][              2:0] o_a_pos,
    output logic [               1:0][              2:0] o_b_pos,
    output logic [               1:0]                    o_lo_conj,
    output logic [               1:0]                    o_hi_conj
);

  localparam int SPACING = 512 / NUM_CH;
  localparam int HALF_ROW = NUM_CH / 2;
  localparam int HALF_ROW_LOG2 = $clog2(HALF_ROW);
  localparam int ROWS_PER_GROUP = 16 / NUM_CH;
  localparam int WORD_LOG2 = EST_WORDS_LOG2;
  localparam int WORD_MASK = (1 << WORD_LOG2) - 1;
  localparam int POINTS = 256;
  localparam int LAST_GROUP = 1 << (WORD_LOG2 - 1);

  function automatic logic [2:0] rev3(input logic [2:0] value);
    return {value[0], value[1], value[2]};
  endfunction

  // group g holds the words g and 32 - g of v_8, that is Z[q] for q = +-g mod 32,
  // and its rows are c = 32 u +- g; eval n of the group is entry n mod M/2 of
  // row n / (M/2) of the group
  int group;
  int eval_base;
  int order;
  int row;
  int entry;
  int q;
  int e;
  int mirror;

  always_comb begin
    group     = int'(i_group);
    eval_base = 2 * int'(i_slot);
    order     = eval_base >> HALF_ROW_LOG2;
    if (group == 0 || group == LAST_GROUP) begin
      row = (order << WORD_LOG2) + group;
    end else if (order[0]) begin
      row = (((order + 1) >> 1) << WORD_LOG2) - group;
    end else begin
      row = ((order >> 1) << WORD_LOG2) + group;
    end

    o_valid = (order < ROWS_PER_GROUP) && (row <= SPACING / 2);
    o_row   = EST_ROW_IDX_W'(row);
    o_pair  = 2'((eval_base & (HALF_ROW - 1)) >> 1);
    o_close = (eval_base & (HALF_ROW - 1)) == HALF_ROW - 2;

    for (int b = 0; b < 2; b++) begin
      entry = (eval_base + b) & (HALF_ROW - 1);
      q     = row + SPACING * entry;
      if (q <= POINTS / 2) begin
        e = q;
        o_lo_conj[b] = 1'b0;
        o_hi_conj[b] = (q == POINTS / 2);
      end else begin
        e = POINTS - q;
        o_lo_conj[b] = 1'b1;
        o_hi_conj[b] = 1'b1;
      end
      mirror     = (POINTS - e) & (POINTS - 1);
      o_tw[b]    = EST_BIN_IDX_W'(e);
      o_swap[b]  = (e & WORD_MASK) != group;
      o_a_pos[b] = rev3(3'(e >> WORD_LOG2));
      o_b_pos[b] = rev3(3'(mirror >> WORD_LOG2));
    end
  end

endmodule
