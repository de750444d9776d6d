module tim_miter (
    input logic clk,
    input logic in_vld,
    input logic [12:0] in_hdr,
    input logic [17:0] in_i,
    input logic [17:0] in_q,
    input logic [159:0] sps,
    input logic [255:0] loop,
    input logic [15:0] mod,
    input logic load_vld,
    input logic [4:0] load_ch,
    input logic [5:0] load_rolloff,
    input logic load_lane
);

  // reset in the first cycle only
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  // a channel starts with the flushing token of the commit that enables it
  // (interface specification, Clock and reset)
  reg [7:0] seen = 8'd0;
  wire [2:0] ch = in_hdr[10:8];
  always @(posedge clk) begin
    if (in_vld && !init) seen[ch] <= 1'b1;
  end
  always @(*) begin
    assume (in_hdr[12:11] == 2'd0);
    if (in_vld && !seen[ch]) assume (in_hdr[0] && in_hdr[1]);
  end

  wire gold_vld;
  wire gate_vld;
  wire [12:0] gold_hdr;
  wire [12:0] gate_hdr;
  wire [17:0] gold_i;
  wire [17:0] gate_i;
  wire [17:0] gold_q;
  wire [17:0] gate_q;

  mcd_tim #(
      .NUM_CHANNELS(8)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .chflt_vld(in_vld),
      .chflt_hdr(in_hdr),
      .chflt_i(in_i),
      .chflt_q(in_q),
      .ctl_sps(sps),
      .ctl_loop(loop),
      .ctl_mod(mod),
      .ctl_mf_load_vld(load_vld),
      .ctl_mf_load_ch(load_ch),
      .ctl_mf_load_rolloff(load_rolloff),
      .ctl_mf_load_lane(load_lane),
      .tim_vld(gold_vld),
      .tim_hdr(gold_hdr),
      .tim_i(gold_i),
      .tim_q(gold_q)
  );

  mcd_tim_mutant #(
      .NUM_CHANNELS(8)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .chflt_vld(in_vld),
      .chflt_hdr(in_hdr),
      .chflt_i(in_i),
      .chflt_q(in_q),
      .ctl_sps(sps),
      .ctl_loop(loop),
      .ctl_mod(mod),
      .ctl_mf_load_vld(load_vld),
      .ctl_mf_load_ch(load_ch),
      .ctl_mf_load_rolloff(load_rolloff),
      .ctl_mf_load_lane(load_lane),
      .tim_vld(gate_vld),
      .tim_hdr(gate_hdr),
      .tim_i(gate_i),
      .tim_q(gate_q)
  );

  always @(*) begin
    if (!init) begin
      assert (gold_vld == gate_vld);
      if (gold_vld) assert ({gold_hdr, gold_i, gold_q} == {gate_hdr, gate_i, gate_q});
    end
  end

endmodule
