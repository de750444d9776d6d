// The Liberty views give no read-during-write behaviour, so a read of the word
// being written returns x.
`define FAKEREGFILE_MODEL(name, depth, width, aw) \
module name ( \
    output reg [width-1:0] rdata_out, \
    input wire [aw-1:0] raddr_in, \
    input wire ren_in, \
    input wire [width-1:0] wdata_in, \
    input wire [aw-1:0] waddr_in, \
    input wire wen_in, \
    input wire [width-1:0] wmask_in, \
    input wire rclk, \
    input wire wclk \
); \
  reg [width-1:0] mem[0:depth-1]; \
  always @(posedge wclk) begin \
    if (wen_in) begin \
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in); \
    end \
  end \
  always @(posedge rclk) begin \
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin \
      rdata_out <= mem[raddr_in]; \
    end else begin \
      rdata_out <= {width{1'bx}}; \
    end \
  end \
endmodule

`FAKEREGFILE_MODEL(fakeregfile_32x46, 32, 46, 5)
`FAKEREGFILE_MODEL(fakeregfile_64x64, 64, 64, 6)
`FAKEREGFILE_MODEL(fakeregfile_128x64, 128, 64, 7)

`undef FAKEREGFILE_MODEL
