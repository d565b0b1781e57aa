module tic_ram_sp #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

`ifndef SYNTHESIS

  // simulation model
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

`else

  // the macro drives its output on every enabled cycle and leaves it undefined
  // otherwise, so the word of the last read is kept in flip-flops
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] hold_r;
  logic             read_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
    hold_r <= o_rdata;
  end

  assign o_rdata = read_r ? macro_rdata : hold_r;

  // macro tiling
  if ((DEPTH == 32 || DEPTH == 64) && (WIDTH == 208 || WIDTH == 256)) begin : g_64x256
    localparam int MACRO_W = 256;
    logic [MACRO_W-1:0] rdata_wide;

    assign macro_rdata = rdata_wide[WIDTH-1:0];

    if (WIDTH < MACRO_W) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_wide[MACRO_W-1:WIDTH];
    end

    fakeram7_64x256 u_ram (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(6'(i_addr)),
        .wd_in  (MACRO_W'(i_wdata)),
        .rd_out (rdata_wide)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (macro_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
    localparam int HALF_W = 32;
    logic [2*HALF_W-1:0] wdata_wide;
    logic [2*HALF_W-1:0] rdata_wide;
    logic                unused_pad;

    assign wdata_wide  = (2 * HALF_W)'(i_wdata);
    assign macro_rdata = rdata_wide[WIDTH-1:0];
    assign unused_pad  = ^rdata_wide[2*HALF_W-1:WIDTH];

    for (genvar h = 0; h < 2; h++) begin : g_half
      fakeram7_256x32 u_ram (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (wdata_wide[h*HALF_W+:HALF_W]),
          .rd_out (rdata_wide[h*HALF_W+:HALF_W])
      );
    end
  end else if (DEPTH > 64 && DEPTH <= 128 && WIDTH % 64 == 0) begin : g_rows_128x64
    // spectrum, weight and power rows of the spectral path, tiled across the width
    localparam int MACRO_W = 64;
    localparam int TILES = WIDTH / MACRO_W;

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      fakeram7_128x64 u_ram (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(7'(i_addr)),
          .wd_in  (i_wdata[t*MACRO_W+:MACRO_W]),
          .rd_out (macro_rdata[t*MACRO_W+:MACRO_W])
      );
    end
  end else if (DEPTH > 8 && DEPTH < 64 && WIDTH % 64 == 0) begin : g_rows_64x256
    localparam int MACRO_W = 256;
    localparam int TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int PAD_W = TILES * MACRO_W;
    logic [PAD_W-1:0] wdata_wide;
    logic [PAD_W-1:0] rdata_wide;

    assign wdata_wide  = PAD_W'(i_wdata);
    assign macro_rdata = rdata_wide[WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_wide[PAD_W-1:WIDTH];
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      fakeram7_64x256 u_ram (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(6'(i_addr)),
          .wd_in  (wdata_wide[t*MACRO_W+:MACRO_W]),
          .rd_out (rdata_wide[t*MACRO_W+:MACRO_W])
      );
    end
  end else begin : g_unmapped
    $fatal(1, "tic_ram_sp has no macro tiling for DEPTH %0d and WIDTH %0d", DEPTH, WIDTH);
  end

`endif

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule
