`timescale 1ns / 1ps

module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output reg [31:0] rd_out
);

  localparam integer DEPTH = 256;
  localparam integer WIDTH = 32;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  // write, or corrupt what an unknown control could reach
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (row = 0; row < DEPTH; row = row + 1) mem[row] <= {WIDTH{1'bx}};
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else begin
        mem[addr_in] <= {WIDTH{1'bx}};
      end
    end
  end

  // The Lib gives rd_out a single rising_edge arc from clk and no condition that
  // makes it unknown, so it changes only on an enabled read and holds its word
  // through idle and write cycles.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {WIDTH{1'bx}} : mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
