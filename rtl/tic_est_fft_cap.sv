module tic_est_fft_cap
  import tic_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_cap_we,
    input  logic [EST_WORDS_LOG2-1:0]          i_cap_addr,
    input  logic [         LANES-1:0][S_W-1:0] i_cap_data,
    input  logic                               i_rd_en,
    input  logic [EST_WORDS_LOG2-1:0]          i_rd_addr,
    output logic [         LANES-1:0][S_W-1:0] o_rd_data,
    output logic                               o_pending
);

  localparam int WORDS = 1 << EST_WORDS_LOG2;
  localparam int RAM_W = LANES * S_W;

  logic                               we_r;
  logic [EST_WORDS_LOG2-1:0]          addr_r;
  logic [         LANES-1:0][S_W-1:0] data_r;
  logic [         RAM_W-1:0]          ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r <= 1'b0;
    end else begin
      we_r <= i_cap_we;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r <= i_cap_addr;
    data_r <= i_cap_data;
  end

  tic_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (we_r || i_rd_en),
      .i_we   (we_r),
      .i_addr (we_r ? addr_r : i_rd_addr),
      .i_wdata(data_r),
      .o_rdata(ram_rdata)
  );

  assign o_rd_data = ram_rdata;
  assign o_pending = we_r;

`ifndef SYNTHESIS
  a_read_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(we_r && i_rd_en));
`endif

endmodule
