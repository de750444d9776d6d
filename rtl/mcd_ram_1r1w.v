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
    output wire [DW-1:0] rdata
);

`ifdef MCD_ASAP7_MACROS
  localparam integer USE_MACRO = 1;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if ((USE_MACRO != 0) && (DW * DEPTH > 4096)) begin : g_macro
      localparam integer MACRO_W = 46;
      localparam integer MACRO_D = 32;
      localparam integer MACRO_AW = 5;
      localparam integer COLS = (DW + MACRO_W - 1) / MACRO_W;
      localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam integer EXT_AW = AW + MACRO_AW;

      // arrays above the synthesis memory limit are tiled from 1r1w register files
      wire [EXT_AW-1:0] macro_raddr;
      wire [EXT_AW-1:0] macro_waddr;
      wire [COLS*MACRO_W-1:0] macro_wdata;
      wire [COLS*MACRO_W-1:0] macro_rdata[0:ROWS-1];
      genvar row;
      genvar col;

      assign macro_wdata = {{(COLS * MACRO_W - DW) {1'b0}}, wdata};
      assign macro_raddr = {{MACRO_AW{1'b0}}, raddr};
      assign macro_waddr = {{MACRO_AW{1'b0}}, waddr};

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_32x46 u_macro (
              .rdata_out(macro_rdata[row][col*MACRO_W+:MACRO_W]),
              .raddr_in(macro_raddr[MACRO_AW-1:0]),
              .ren_in(re && ((macro_raddr >> MACRO_AW) == row)),
              .wdata_in(macro_wdata[col*MACRO_W+:MACRO_W]),
              .waddr_in(macro_waddr[MACRO_AW-1:0]),
              .wen_in(we && ((macro_waddr >> MACRO_AW) == row)),
              .wmask_in({MACRO_W{1'b1}}),
              .rclk(clk),
              .wclk(clk)
          );
        end
      end

      if (ROWS > 1) begin : g_rsel
        localparam integer ROW_W = $clog2(ROWS);
        reg [ROW_W-1:0] macro_row_q;

        always @(posedge clk) begin
          if (re) begin
            macro_row_q <= macro_raddr[MACRO_AW+:ROW_W];
          end
        end

        assign rdata = macro_rdata[macro_row_q][DW-1:0];
      end else begin : g_rone
        assign rdata = macro_rdata[0][DW-1:0];
      end
    end else begin : g_array
      reg [DW-1:0] mem[0:DEPTH-1];
      reg [DW-1:0] array_rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // read data is defined only in the cycle after a read, and a read that
      // meets a write to the same word returns x, so callers register and bypass
      always @(posedge clk) begin
        if (re && !(we && (waddr == raddr))) begin
          array_rdata_q <= mem[raddr];
        end else begin
          array_rdata_q <= {DW{1'bx}};
        end
      end

      assign rdata = array_rdata_q;
    end
  endgenerate

endmodule
