module tic_eq_regs
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 8,
    parameter int IN_W = 16,
    parameter int EQ_SHAPES = 3,
    parameter int BASIS_TAPS = 15
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_psel,
    input  logic                                                     i_penable,
    input  logic                                                     i_pwrite,
    input  logic     [EQ_APB_ADDR_W-1:0]                             i_paddr,
    input  logic     [             31:0]                             i_pwdata,
    input  logic     [              3:0]                             i_pstrb,
    input  logic     [              2:0]                             i_pprot,
    output logic     [             31:0]                             o_prdata,
    output logic                                                     o_pready,
    output logic                                                     o_pslverr,
    output logic                                                     o_irq,
    output eq_mode_e                                                 o_mode,
    output logic                                                     o_apply,
    output logic     [       NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] o_fg,
    input  logic     [       NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] i_act,
    input  logic     [       SWAP_W-1:0]                             i_swap_count,
    input  logic                                                     i_apply_pending,
    input  logic     [    EQ_DROP_W-1:0]                             i_drop_count,
    input  logic     [       NUM_CH-1:0]                             i_ovr_ch,
    input  logic     [       NUM_CH-1:0]                             i_sat_ch
);

  localparam int ORDERS = eq_orders(EQ_SHAPES);
  localparam int CH_W = $clog2(NUM_CH);
  localparam int IDX_W = 4;
  localparam int BLOCK_LSB = 9;
  localparam int STRIDE = EQ_ORDER_STRIDE_LOG2;

  localparam logic [31:0] CONFIG_WORD = {
    3'b0, 5'(EQ_LATENCY), 3'b0, 5'(BASIS_TAPS), 3'(EQ_SHAPES), 5'(IN_W), 3'b0, 5'(NUM_CH)
  };

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_APPLY,
    SEL_FG,
    SEL_ACT,
    SEL_SWAP_COUNT,
    SEL_STATUS,
    SEL_STICKY_OVR,
    SEL_STICKY_OSAT,
    SEL_IRQ_EN,
    SEL_IRQ_STATUS
  } reg_sel_e;

  // register fields
  eq_mode_e                                                 mode_r;
  eq_mode_e                                                 mode_nxt;
  logic     [       NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] fg_r;
  logic     [       NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] fg_nxt;
  logic     [       NUM_CH-1:0]                             sticky_ovr_r;
  logic     [       NUM_CH-1:0]                             sticky_ovr_nxt;
  logic     [       NUM_CH-1:0]                             sticky_osat_r;
  logic     [       NUM_CH-1:0]                             sticky_osat_nxt;
  logic                                                     irq_en_r;
  logic                                                     irq_en_nxt;
  logic                                                     irq_sat_r;
  logic                                                     irq_sat_nxt;
  logic                                                     irq_r;

  // apb state
  logic                                                     xfer_r;
  logic                                                     xfer_nxt;
  logic                                                     rd_wait_r;
  logic                                                     rd_err_r;
  logic     [             31:0]                             rd_data_r;
  logic                                                     setup;
  logic                                                     access;
  logic                                                     orphan;
  logic                                                     rd_first;
  logic                                                     rd_done;
  logic                                                     wr_fire;
  logic                                                     wr_err;
  logic                                                     wr_en;

  // decode
  reg_sel_e                                                 sel;
  logic     [   EQ_ORDER_W-1:0]                             order;
  logic     [        IDX_W-1:0]                             idx;
  logic     [         CH_W-1:0]                             ch;
  logic                                                     array_ok;
  logic                                                     aligned;
  logic     [EQ_APB_ADDR_W-1:0]                             block_base;
  logic                                                     sel_ro;
  logic                                                     sel_legal;

  // write data
  logic     [             31:0]                             byte_mask;
  logic     [             31:0]                             set_mask;
  logic     [             31:0]                             old_word;
  logic     [             31:0]                             new_word;
  logic     [             31:0]                             rd_word;
  logic     [             31:0]                             status_word;
  logic                                                     sat_event;

  // address decode
  assign aligned = i_paddr[1:0] == 2'b00;
  assign idx = i_paddr[IDX_W+1:2];
  assign ch = idx[CH_W-1:0];
  assign order = i_paddr[STRIDE+EQ_ORDER_W-1:STRIDE];
  assign array_ok = aligned && (32'(idx) < NUM_CH) && (32'(order) < ORDERS);
  assign block_base = {i_paddr[EQ_APB_ADDR_W-1:BLOCK_LSB], {BLOCK_LSB{1'b0}}};

  always_comb begin
    sel = SEL_NONE;
    unique case (i_paddr)
      EQ_REG_ID:          sel = SEL_ID;
      EQ_REG_VERSION:     sel = SEL_VERSION;
      EQ_REG_CONFIG:      sel = SEL_CONFIG;
      EQ_REG_CTRL:        sel = SEL_CTRL;
      EQ_REG_APPLY:       sel = SEL_APPLY;
      EQ_REG_SWAP_COUNT:  sel = SEL_SWAP_COUNT;
      EQ_REG_STATUS:      sel = SEL_STATUS;
      EQ_REG_STICKY_OVR:  sel = SEL_STICKY_OVR;
      EQ_REG_STICKY_OSAT: sel = SEL_STICKY_OSAT;
      EQ_REG_IRQ_EN:      sel = SEL_IRQ_EN;
      EQ_REG_IRQ_STATUS:  sel = SEL_IRQ_STATUS;
      default: begin
        if (array_ok && block_base == EQ_REG_FG) sel = SEL_FG;
        if (array_ok && block_base == EQ_REG_ACT) sel = SEL_ACT;
      end
    endcase
  end

  always_comb begin
    unique case (sel)
      SEL_ID, SEL_VERSION, SEL_CONFIG, SEL_ACT, SEL_SWAP_COUNT, SEL_STATUS: sel_ro = 1'b1;
      default: sel_ro = 1'b0;
    endcase
  end

  assign status_word = {i_drop_count, 12'b0, i_apply_pending, 1'b0, mode_r};

  // read and write muxes
  always_comb begin
    old_word = '0;
    unique case (sel)
      SEL_CTRL:   old_word = 32'(mode_r);
      SEL_FG:     old_word = 32'(fg_r[ch][order]);
      SEL_IRQ_EN: old_word = 32'(irq_en_r) << EQ_IRQ_SATURATION;
      default:    old_word = '0;
    endcase
  end

  always_comb begin
    rd_word = old_word;
    unique case (sel)
      SEL_ID:          rd_word = EQ_BLOCK_ID;
      SEL_VERSION:     rd_word = EQ_BLOCK_VERSION;
      SEL_CONFIG:      rd_word = CONFIG_WORD;
      SEL_APPLY:       rd_word = 32'(i_apply_pending);
      SEL_ACT:         rd_word = 32'($signed(i_act[ch][order]));
      SEL_SWAP_COUNT:  rd_word = 32'(i_swap_count);
      SEL_STATUS:      rd_word = status_word;
      SEL_STICKY_OVR:  rd_word = 32'(sticky_ovr_r);
      SEL_STICKY_OSAT: rd_word = 32'(sticky_osat_r);
      SEL_IRQ_STATUS:  rd_word = 32'(irq_sat_r) << EQ_IRQ_SATURATION;
      default:         rd_word = old_word;
    endcase
  end

  // byte merge and legality
  assign byte_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign new_word  = (old_word & ~byte_mask) | (i_pwdata & byte_mask);
  assign set_mask  = i_pwdata & byte_mask;

  always_comb begin
    unique case (sel)
      SEL_NONE: sel_legal = 1'b0;
      SEL_CTRL: sel_legal = new_word[1:0] != 2'd3;
      SEL_FG:   sel_legal = eq_coef_legal(new_word[COEF_W-1:0], int'(order));
      default:  sel_legal = 1'b1;
    endcase
  end

  // apb handshake
  assign setup = i_psel & ~i_penable;
  assign access = i_rst_n & i_psel & i_penable & xfer_r;
  assign rd_first = access & ~i_pwrite & ~rd_wait_r;
  assign rd_done = access & ~i_pwrite & rd_wait_r;
  assign wr_fire = access & i_pwrite;
  assign orphan = i_rst_n & i_psel & i_penable & ~xfer_r;
  assign wr_err = sel_ro | ~sel_legal;
  assign wr_en = wr_fire & ~wr_err;

  // an access phase without a setup phase of its own was cut by reset, and it is ended
  // at once with an error and no effect, because the master holds it until PREADY
  assign o_pready = wr_fire | rd_done | orphan;
  assign o_pslverr = (wr_fire & wr_err) | (rd_done & rd_err_r) | orphan;
  assign o_prdata = rd_done ? rd_data_r : '0;

  always_comb begin
    xfer_nxt = xfer_r;
    if (setup) begin
      xfer_nxt = 1'b1;
    end else if (!i_psel || o_pready) begin
      xfer_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xfer_r    <= 1'b0;
      rd_wait_r <= 1'b0;
      rd_err_r  <= 1'b0;
    end else begin
      xfer_r    <= xfer_nxt;
      rd_wait_r <= rd_first;
      rd_err_r  <= rd_first & (sel == SEL_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_first) begin
      rd_data_r <= rd_word;
    end
  end

  // writable fields
  always_comb begin
    mode_nxt   = mode_r;
    fg_nxt     = fg_r;
    irq_en_nxt = irq_en_r;
    if (wr_en) begin
      unique case (sel)
        SEL_CTRL:   mode_nxt = eq_mode_e'(new_word[1:0]);
        SEL_FG:     fg_nxt[ch][order] = new_word[COEF_W-1:0];
        SEL_IRQ_EN: irq_en_nxt = new_word[EQ_IRQ_SATURATION];
        default:    ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= EQ_MODE_BYPASS;
      fg_r     <= '0;
      irq_en_r <= 1'b0;
    end else begin
      mode_r   <= mode_nxt;
      fg_r     <= fg_nxt;
      irq_en_r <= irq_en_nxt;
    end
  end

  // apply request, combinational so that it is pending from the cycle after the write
  assign o_apply   = wr_en & (sel == SEL_APPLY) & set_mask[0];

  // a write-one-to-clear loses against an event on the same bit
  assign sat_event = (|i_ovr_ch) | (|i_sat_ch);

  always_comb begin
    sticky_ovr_nxt  = sticky_ovr_r;
    sticky_osat_nxt = sticky_osat_r;
    irq_sat_nxt     = irq_sat_r;
    if (wr_en) begin
      unique case (sel)
        SEL_STICKY_OVR:  sticky_ovr_nxt = sticky_ovr_r & ~set_mask[NUM_CH-1:0];
        SEL_STICKY_OSAT: sticky_osat_nxt = sticky_osat_r & ~set_mask[NUM_CH-1:0];
        SEL_IRQ_STATUS:  irq_sat_nxt = irq_sat_r & ~set_mask[EQ_IRQ_SATURATION];
        default:         ;
      endcase
    end
    sticky_ovr_nxt  = sticky_ovr_nxt | i_ovr_ch;
    sticky_osat_nxt = sticky_osat_nxt | i_sat_ch;
    irq_sat_nxt     = irq_sat_nxt | sat_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_ovr_r  <= '0;
      sticky_osat_r <= '0;
      irq_sat_r     <= 1'b0;
      irq_r         <= 1'b0;
    end else begin
      sticky_ovr_r  <= sticky_ovr_nxt;
      sticky_osat_r <= sticky_osat_nxt;
      irq_sat_r     <= irq_sat_nxt;
      irq_r         <= irq_sat_nxt & irq_en_nxt;
    end
  end

  assign o_irq  = irq_r & i_rst_n;
  assign o_mode = mode_r;
  assign o_fg   = fg_r;

  // protection and the bits above each field are ignored
  logic unused;
  assign unused = ^{i_pprot, set_mask, new_word};

`ifndef SYNTHESIS
  localparam int HELD_W = $bits(eq_mode_e) + NUM_CH * MAX_ORDERS * COEF_W + 1;

  logic [HELD_W-1:0] held;
  logic              fg_legal;

  assign held = {mode_r, fg_r, irq_en_r};

  always_comb begin
    fg_legal = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < MAX_ORDERS; p++) begin
        if (p < ORDERS) begin
          fg_legal = fg_legal & eq_coef_legal(fg_r[c][p], p);
        end else if (fg_r[c][p] != '0) begin
          fg_legal = 1'b0;
        end
      end
    end
  end

  // apb response
  a_pready_in_access :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable);
  a_pslverr_with_pready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  a_prdata_only_on_read :
  assert property (@(posedge i_clk) (o_prdata != '0) |-> o_pready && !i_pwrite);
  a_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_r && o_pready && !i_pwrite |-> $past(
      i_psel && i_penable && !i_pwrite && !o_pready
  ));
  a_write_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_r && i_psel && i_penable && i_pwrite |-> o_pready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq && o_prdata == '0);
  a_no_setup_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !xfer_r |-> o_pready && o_pslverr && o_prdata == '0 && !wr_en);

  // an erroring write changes no register
  a_error_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr && i_pwrite |=> $stable(held));
  a_config_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      held
  ) |-> $past(
      wr_en
  ));
  a_error_no_apply :
  assert property (@(posedge i_clk) o_pslverr |-> !o_apply);
  a_apply_is_write :
  assert property (@(posedge i_clk) o_apply |-> o_pready && i_pwrite && !o_pslverr);

  // held fields stay legal
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r != 2'd3);
  a_fg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fg_legal);

  // interrupt line and status
  a_irq_matches :
  assert property (@(posedge i_clk) o_irq == (i_rst_n && irq_sat_r && irq_en_r));
  a_irq_event_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sat_event |=> irq_sat_r);
  a_sticky_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |{i_ovr_ch, i_sat_ch} |=> ((sticky_ovr_r & $past(
      i_ovr_ch
  )) == $past(
      i_ovr_ch
  )) && ((sticky_osat_r & $past(
      i_sat_ch
  )) == $past(
      i_sat_ch
  )));
`endif

endmodule
