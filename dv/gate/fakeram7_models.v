`timescale 1ns / 1ps

module gate_ram #(
    parameter integer ADDR_W = 7,
    parameter integer WIDTH  = 64
) (
    input clk,
    input ce_in,
    input we_in,
    input [ADDR_W-1:0] addr_in,
    input [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  localparam integer DEPTH = 1 << ADDR_W;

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

module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
  gate_ram #(.ADDR_W(6), .WIDTH(256)) u_ram (.*);
endmodule

module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);
  gate_ram #(.ADDR_W(7), .WIDTH(64)) u_ram (.*);
endmodule

module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output [31:0] rd_out
);
  gate_ram #(.ADDR_W(8), .WIDTH(32)) u_ram (.*);
endmodule
