module mcd_ram_1r1w #(
    parameter integer DW = 32,
    parameter integer DEPTH = 32,
    parameter integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  input wire clk;
  input wire we;
  input wire [AW-1:0] waddr;
  input wire [DW-1:0] wdata;
  input wire re;
  input wire [AW-1:0] raddr;
  output wire [DW-1:0] rdata;

`ifdef MCD_ASAP7_MACROS
  localparam integer USE_MACRO = 1;
`else
  localparam integer USE_MACRO = 0;
`endif

  // Areas are in units of 0.01 um2. A register file is counted with its 2 um
  // placement halo, and a flop array bit with its write enable and read
  // multiplexer synthesizes to about 5 cells and 0.65 um2. An array goes to
  // register files only when its tiles take less area than the flops. This
  // keeps arrays below about 320 bits in flops, and 8-word arrays whose width
  // leaves most of the last tile empty. The hold buffers that the 50 ps hold
  // time of the tile inputs needs at the fast corner are not counted.
  localparam integer FLOP_BIT_AREA = 65;
  localparam integer SMALL_AREA = 20966;
  localparam integer MEDIUM_AREA = 39552;
  localparam integer LARGE_AREA = 46474;

  // tiles per shape (32x46, 64x64, 128x64)
  localparam integer SMALL_TILES = ((DW + 45) / 46) * ((DEPTH + 31) / 32);
  localparam integer MEDIUM_TILES = ((DW + 63) / 64) * ((DEPTH + 63) / 64);
  localparam integer LARGE_TILES = ((DW + 63) / 64) * ((DEPTH + 127) / 128);

  localparam integer FLOP_AREA = FLOP_BIT_AREA * DW * DEPTH;
  localparam integer SMALL_TOTAL = SMALL_AREA * SMALL_TILES;
  localparam integer MEDIUM_TOTAL = MEDIUM_AREA * MEDIUM_TILES;
  localparam integer LARGE_TOTAL = LARGE_AREA * LARGE_TILES;

  // shape with the least total area, 0 for 32x46, 1 for 64x64, 2 for 128x64
  localparam integer SHAPE = ((SMALL_TOTAL <= MEDIUM_TOTAL) && (SMALL_TOTAL <= LARGE_TOTAL)) ? 0 :
      (MEDIUM_TOTAL <= LARGE_TOTAL) ? 1 : 2;
  localparam integer MACRO_TOTAL = (SHAPE == 0) ? SMALL_TOTAL :
      (SHAPE == 1) ? MEDIUM_TOTAL : LARGE_TOTAL;

  // register file tile
  `define MCD_RAM_TILE(cell) \
  cell u_macro ( \
      .rdata_out(macro_rdata[row][col*MACRO_W+:MACRO_W]), \
      .raddr_in(macro_raddr[MACRO_AW-1:0]), \
      .ren_in(row_ren), \
      .wdata_in(macro_wdata[col*MACRO_W+:MACRO_W]), \
      .waddr_in(macro_waddr[MACRO_AW-1:0]), \
      .wen_in(row_wen), \
      .wmask_in({MACRO_W{1'b1}}), \
      .rclk(clk), \
      .wclk(clk) \
  );

  generate
    // The register files sample the read address at the rising edge of rclk
    // and drive read data 218 ps after that edge, which keeps the read latency
    // of the flop array at one cycle. Their Liberty views give no result for a
    // read of the word being written, which is undefined here too.
    if ((USE_MACRO != 0) && (MACRO_TOTAL < FLOP_AREA)) begin : g_macro
      localparam integer MACRO_W = (SHAPE == 0) ? 46 : 64;
      localparam integer MACRO_AW = (SHAPE == 0) ? 5 : (SHAPE == 1) ? 6 : 7;
      localparam integer MACRO_D = 1 << MACRO_AW;
      localparam integer COLS = (DW + MACRO_W - 1) / MACRO_W;
      localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam integer EXT_AW = AW + MACRO_AW;

      wire [EXT_AW-1:0] macro_raddr;
      wire [EXT_AW-1:0] macro_waddr;
      wire [COLS*MACRO_W-1:0] macro_wdata;
      wire [COLS*MACRO_W-1:0] macro_rdata[0:ROWS-1];
      genvar row;
      genvar col;

      // zero extension keeps the row index defined when the array is
      // shallower than a tile
      assign macro_wdata = {{(COLS * MACRO_W - DW) {1'b0}}, wdata};
      assign macro_raddr = {{MACRO_AW{1'b0}}, raddr};
      assign macro_waddr = {{MACRO_AW{1'b0}}, waddr};

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ren = re && ((macro_raddr >> MACRO_AW) == row);
        wire row_wen = we && ((macro_waddr >> MACRO_AW) == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (SHAPE == 0) begin : g_small
            `MCD_RAM_TILE(fakeregfile_32x46)
          end else if (SHAPE == 1) begin : g_medium
            `MCD_RAM_TILE(fakeregfile_64x64)
          end else begin : g_large
            `MCD_RAM_TILE(fakeregfile_128x64)
          end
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

  `undef MCD_RAM_TILE

endmodule
