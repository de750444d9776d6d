module mcd_ram_1r1w #(
    parameter integer DW = 32,
    parameter integer DEPTH = 32,
    parameter integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire we,
    input wire [AW-1:0] waddr,
    input wire [DW-1:0] wdata,
    input wire re,
    input wire [AW-1:0] raddr,
    output reg [DW-1:0] rdata
);

  reg [DW-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // a read that meets a write to the same word returns x, so callers bypass
  always @(posedge clk) begin
    if (re) begin
      if (we && (waddr == raddr)) begin
        rdata <= {DW{1'bx}};
      end else begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
