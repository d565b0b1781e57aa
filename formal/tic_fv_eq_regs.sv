module tic_fv_eq_regs
  import tic_eq_pkg::*;
#(
    parameter int NUM_CH = 4,
    parameter int IN_W = 10,
    parameter int EQ_SHAPES = 2,
    parameter int BASIS_TAPS = 7
) (
    input logic                                                 i_clk,
    input logic                                                 i_rst_n,
    input logic                                                 i_psel,
    input logic                                                 i_penable,
    input logic                                                 i_pwrite,
    input logic [EQ_APB_ADDR_W-1:0]                             i_paddr,
    input logic [             31:0]                             i_pwdata,
    input logic [              3:0]                             i_pstrb,
    input logic [              2:0]                             i_pprot,
    input logic [       NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] i_act,
    input logic [       SWAP_W-1:0]                             i_swap_count,
    input logic                                                 i_apply_pending,
    input logic [    EQ_DROP_W-1:0]                             i_drop_count,
    input logic [       NUM_CH-1:0]                             i_ovr_ch,
    input logic [       NUM_CH-1:0]                             i_sat_ch
);

  localparam int ORDERS = eq_orders(EQ_SHAPES);

  logic     [      31:0]                             prdata;
  logic                                              pready;
  logic                                              pslverr;
  logic                                              irq;
  eq_mode_e                                          mode;
  logic                                              apply;
  logic     [NUM_CH-1:0][MAX_ORDERS-1:0][COEF_W-1:0] fg;

  tic_eq_regs #(
      .NUM_CH    (NUM_CH),
      .IN_W      (IN_W),
      .EQ_SHAPES (EQ_SHAPES),
      .BASIS_TAPS(BASIS_TAPS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .o_mode         (mode),
      .o_apply        (apply),
      .o_fg           (fg),
      .i_act          (i_act),
      .i_swap_count   (i_swap_count),
      .i_apply_pending(i_apply_pending),
      .i_drop_count   (i_drop_count),
      .i_ovr_ch       (i_ovr_ch),
      .i_sat_ch       (i_sat_ch)
  );

  // held configuration and the set and clear bits
  localparam int CFG_W = $bits(mode) + $bits(fg) + 1;

  localparam int STATUS_W = 2 * NUM_CH + 1;

  logic [   CFG_W-1:0] cfg;
  logic [   CFG_W-1:0] cfg_r;
  logic [  NUM_CH-1:0] sticky_ovr;
  logic [  NUM_CH-1:0] sticky_osat;
  logic                irq_status;
  logic                irq_en;
  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] status_r;

  assign cfg = {mode, fg, irq_en};
  assign status = {sticky_ovr, sticky_osat, irq_status};
  assign sticky_ovr = u_regs.sticky_ovr_r;
  assign sticky_osat = u_regs.sticky_osat_r;
  assign irq_status = u_regs.irq_sat_r;
  assign irq_en = u_regs.irq_en_r;

  // the checker's own view of the transfer
  logic        access;
  logic        write_ok;
  logic [31:0] byte_mask;
  logic [31:0] set_bits;
  logic        unaligned;
  logic        read_only;
  logic        fg_legal;

  assign access = i_rst_n && i_psel && i_penable;
  assign write_ok = pready && i_pwrite && !pslverr;
  assign byte_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign set_bits = i_pwdata & byte_mask;
  assign unaligned = i_paddr[1:0] != 2'b00;
  assign read_only = i_paddr == EQ_REG_ID || i_paddr == EQ_REG_VERSION || i_paddr == EQ_REG_CONFIG
      || i_paddr == EQ_REG_SWAP_COUNT || i_paddr == EQ_REG_STATUS;

  always_comb begin
    fg_legal = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < MAX_ORDERS; p++) begin
        if (p < ORDERS) begin
          if ($signed(
                  fg[c][p]
              ) > COEF_W'(eq_coef_clamp(
                  p
              )) || $signed(
                  fg[c][p]
              ) < -COEF_W'(eq_coef_clamp(
                  p
              )))
            fg_legal = 1'b0;
        end else if (fg[c][p] != '0) begin
          fg_legal = 1'b0;
        end
      end
    end
  end

  // previous cycle, and whether a transfer has had its setup phase
  logic              run_r;
  logic              setup_r;
  logic              started_r;
  logic              read_wait_r;
  logic              write_ok_r;
  logic              write_err_r;
  logic              event_r;
  logic [NUM_CH-1:0] ovr_ch_r;
  logic [NUM_CH-1:0] sat_ch_r;
  logic [NUM_CH-1:0] clear_ovr_r;
  logic [NUM_CH-1:0] clear_osat_r;
  logic              clear_irq_r;
  logic [NUM_CH-1:0] sticky_ovr_r;
  logic [NUM_CH-1:0] sticky_osat_r;
  logic              irq_status_r;
  logic [      31:0] read_value_r;
  logic              read_value_known_r;
  logic              no_setup;
  logic              no_setup_r;

  assign no_setup = access && !started_r;

  always_ff @(posedge i_clk) begin
    cfg_r         <= cfg;
    status_r      <= status;
    no_setup_r    <= no_setup;
    run_r         <= i_rst_n;
    setup_r       <= i_rst_n && i_psel && !i_penable;
    started_r     <= i_rst_n && i_psel && (!i_penable || (started_r && !pready));
    read_wait_r   <= access && started_r && !i_pwrite && !pready;
    write_ok_r    <= write_ok;
    write_err_r   <= pslverr && i_pwrite;
    event_r       <= (|i_ovr_ch) || (|i_sat_ch);
    ovr_ch_r      <= i_ovr_ch;
    sat_ch_r      <= i_sat_ch;
    clear_ovr_r   <= write_ok && i_paddr == EQ_REG_STICKY_OVR ? set_bits[NUM_CH-1:0] : '0;
    clear_osat_r  <= write_ok && i_paddr == EQ_REG_STICKY_OSAT ? set_bits[NUM_CH-1:0] : '0;
    clear_irq_r   <= write_ok && i_paddr == EQ_REG_IRQ_STATUS && set_bits[EQ_IRQ_SATURATION];
    sticky_ovr_r  <= sticky_ovr;
    sticky_osat_r <= sticky_osat;
    irq_status_r  <= irq_status;
  end

  // value of the register read, taken in the first access cycle
  always_ff @(posedge i_clk) begin
    read_value_known_r <= 1'b1;
    unique case (i_paddr)
      EQ_REG_ID:          read_value_r <= EQ_BLOCK_ID;
      EQ_REG_VERSION:     read_value_r <= EQ_BLOCK_VERSION;
      EQ_REG_CTRL:        read_value_r <= 32'(mode);
      EQ_REG_APPLY:       read_value_r <= 32'(i_apply_pending);
      EQ_REG_SWAP_COUNT:  read_value_r <= 32'(i_swap_count);
      EQ_REG_STICKY_OVR:  read_value_r <= 32'(sticky_ovr);
      EQ_REG_STICKY_OSAT: read_value_r <= 32'(sticky_osat);
      EQ_REG_IRQ_EN:      read_value_r <= 32'(irq_en) << EQ_IRQ_SATURATION;
      EQ_REG_IRQ_STATUS:  read_value_r <= 32'(irq_status) << EQ_IRQ_SATURATION;
      default: begin
        read_value_r       <= '0;
        read_value_known_r <= 1'b0;
      end
    endcase
  end

  // the proof starts in reset
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // the master holds the transfer from its setup cycle to its completion
  logic [EQ_APB_ADDR_W-1:0] paddr_r;
  logic                     pwrite_r;
  logic [             31:0] pwdata_r;
  logic [              3:0] pstrb_r;

  always_ff @(posedge i_clk) begin
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
  end

  always_comb begin
    if (started_r && i_psel && i_penable) begin
      assume (i_paddr == paddr_r && i_pwrite == pwrite_r && i_pwdata == pwdata_r
              && i_pstrb == pstrb_r);
    end
  end

  // apb response
  a_fv_quiet_in_reset :
  assert property (@(posedge i_clk) i_rst_n || (!pready && !pslverr && !irq && prdata == '0));
  a_fv_pready_in_access :
  assert property (@(posedge i_clk) !pready || access);
  a_fv_pslverr_with_pready :
  assert property (@(posedge i_clk) !pslverr || pready);
  a_fv_prdata_on_read :
  assert property (@(posedge i_clk) prdata == '0 || (pready && !i_pwrite && !pslverr));
  a_fv_write_no_wait :
  assert property (@(posedge i_clk) !(started_r && access && i_pwrite) || pready);
  a_fv_read_one_wait :
  assert property (@(posedge i_clk) !(pready && !i_pwrite && started_r) || read_wait_r);
  a_fv_read_completes :
  assert property (@(posedge i_clk) !(read_wait_r && access && !i_pwrite) || pready);
  a_fv_first_read_waits :
  assert property (@(posedge i_clk) !(setup_r && access && !i_pwrite) || !pready);
  a_fv_read_value :
  assert property (@(posedge i_clk)
      !(pready && !i_pwrite && started_r && read_value_known_r) || prdata == read_value_r);

  // an access with no setup of its own, as after a reset under a held transfer
  a_fv_no_setup_errs :
  assert property (@(posedge i_clk) !no_setup || (pready && pslverr && prdata == '0 && !apply));
  a_fv_no_setup_no_effect :
  assert property (@(posedge i_clk)
      !i_rst_n || !no_setup_r || (cfg == cfg_r && (status_r & ~status) == '0));

  // error responses
  a_fv_unaligned_errs :
  assert property (@(posedge i_clk) !(pready && unaligned) || pslverr);
  a_fv_read_only_errs :
  assert property (@(posedge i_clk) !(pready && i_pwrite && read_only) || pslverr);
  a_fv_mapped_read_ok :
  assert property (@(posedge i_clk)
      !(pready && !i_pwrite && started_r && read_value_known_r) || !pslverr);
  a_fv_error_no_effect :
  assert property (@(posedge i_clk) !i_rst_n || !write_err_r || cfg == cfg_r);
  a_fv_config_by_write :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || cfg == cfg_r || write_ok_r);
  a_fv_config_legal :
  assert property (@(posedge i_clk) !i_rst_n || (fg_legal && mode != 2'd3));

  // w1s apply and w1c sticky bits, where an event wins over a clear
  a_fv_apply_w1s :
  assert property (@(posedge i_clk) apply == (write_ok && i_paddr == EQ_REG_APPLY && set_bits[0]));
  a_fv_sticky_ovr_w1c :
  assert property (@(posedge i_clk)
      !i_rst_n || !run_r || sticky_ovr == ((sticky_ovr_r & ~clear_ovr_r) | ovr_ch_r));
  a_fv_sticky_osat_w1c :
  assert property (@(posedge i_clk)
      !i_rst_n || !run_r || sticky_osat == ((sticky_osat_r & ~clear_osat_r) | sat_ch_r));
  a_fv_irq_status_w1c :
  assert property (@(posedge i_clk)
      !i_rst_n || !run_r || irq_status == ((irq_status_r && !clear_irq_r) || event_r));

  // interrupt line
  a_fv_irq :
  assert property (@(posedge i_clk) irq == (i_rst_n && irq_status && irq_en));

endmodule
