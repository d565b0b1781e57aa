module tic_est_fft_cap
  import tic_pkg::*;
#(
    parameter int ADDR_W = EST_WORDS_LOG2 + 1,
    parameter int DATA_W = 256
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_cap_we,
    input  logic [EST_WORDS_LOG2-1:0]          i_cap_addr,
    input  logic [         LANES-1:0][S_W-1:0] i_cap_data,
    input  logic                               i_rd_en,
    input  logic [        ADDR_W-1:0]          i_rd_addr,
    input  logic                               i_wr_en,
    input  logic [        ADDR_W-1:0]          i_wr_addr,
    input  logic [        DATA_W-1:0]          i_wr_data,
    output logic [        DATA_W-1:0]          o_rd_data
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int CAP_W = LANES * S_W;

  // capture register
  logic                               cap_we_r;
  logic [EST_WORDS_LOG2-1:0]          cap_addr_r;
  logic [         LANES-1:0][S_W-1:0] cap_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_we_r <= 1'b0;
    end else begin
      cap_we_r <= i_cap_we;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_addr_r <= i_cap_addr;
    cap_data_r <= i_cap_data;
  end

  // one port shared by the capture, the transform reads and its writes
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [DATA_W-1:0] ram_wdata;

  always_comb begin
    ram_en    = cap_we_r || i_wr_en || i_rd_en;
    ram_we    = cap_we_r || i_wr_en;
    ram_addr  = i_rd_addr;
    ram_wdata = i_wr_data;
    if (cap_we_r) begin
      ram_addr  = {1'b0, cap_addr_r};
      ram_wdata = DATA_W'(CAP_W'(cap_data_r));
    end else if (i_wr_en) begin
      ram_addr = i_wr_addr;
    end
  end

  tic_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rd_data)
  );

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({cap_we_r, i_wr_en, i_rd_en}));
`endif

endmodule
