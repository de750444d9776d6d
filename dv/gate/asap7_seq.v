// The user-defined primitives of the library flops are updated by Verilator
// within the clock edge, so a value can pass through a chain of flops in one
// cycle. These models of the same cells take the place of the sequential file
// of the ASAP7 library in the Verilator runs.
`define ASAP7_FLOP(name, clock_edge, out, value) \
module name ( \
    out, \
    D, \
    CLK \
); \
  output reg out; \
  input D; \
  input CLK; \
  always @(clock_edge CLK) out <= value; \
endmodule

`ASAP7_FLOP(DFFHQNx1_ASAP7_75t_R, posedge, QN, ~D)
`ASAP7_FLOP(DFFHQNx2_ASAP7_75t_R, posedge, QN, ~D)
`ASAP7_FLOP(DFFHQNx3_ASAP7_75t_R, posedge, QN, ~D)
`ASAP7_FLOP(DFFHQx4_ASAP7_75t_R, posedge, Q, D)
`ASAP7_FLOP(DFFLQNx1_ASAP7_75t_R, negedge, QN, ~D)
`ASAP7_FLOP(DFFLQNx2_ASAP7_75t_R, negedge, QN, ~D)
`ASAP7_FLOP(DFFLQNx3_ASAP7_75t_R, negedge, QN, ~D)
`ASAP7_FLOP(DFFLQx4_ASAP7_75t_R, negedge, Q, D)

`undef ASAP7_FLOP

// SETN wins when both are low, as in the library model
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule
