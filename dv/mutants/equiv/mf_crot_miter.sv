module mf_crot_miter (
    input logic clk,
    input logic in_vld,
    input logic [12:0] in_hdr,
    input logic [17:0] in_i,
    input logic [17:0] in_q,
    input logic [255:0] fstep,
    input logic [63:0] gdelay,
    input logic est_vld,
    input logic [4:0] est_ch,
    input logic [3:0] est_epoch,
    input logic [1:0] est_rcnt,
    input logic [7:0] est_sym,
    input logic [31:0] est_freq
);

  // reset in the first cycle only
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  wire gold_vld;
  wire gate_vld;
  wire [12:0] gold_hdr;
  wire [12:0] gate_hdr;
  wire [17:0] gold_i;
  wire [17:0] gate_i;
  wire [17:0] gold_q;
  wire [17:0] gate_q;

  mcd_mf_crot #(
      .NUM_CHANNELS(8)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(in_vld),
      .in_hdr(in_hdr),
      .in_i(in_i),
      .in_q(in_q),
      .ctl_mf_fstep(fstep),
      .ctl_mf_gdelay(gdelay),
      .car_est_vld(est_vld),
      .car_est_ch(est_ch),
      .car_est_epoch(est_epoch),
      .car_est_rcnt(est_rcnt),
      .car_est_sym(est_sym),
      .car_est_freq(est_freq),
      .out_vld_s5(gold_vld),
      .out_hdr_s5(gold_hdr),
      .out_i_s6(gold_i),
      .out_q_s6(gold_q)
  );

  mcd_mf_crot_mutant #(
      .NUM_CHANNELS(8)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(in_vld),
      .in_hdr(in_hdr),
      .in_i(in_i),
      .in_q(in_q),
      .ctl_mf_fstep(fstep),
      .ctl_mf_gdelay(gdelay),
      .car_est_vld(est_vld),
      .car_est_ch(est_ch),
      .car_est_epoch(est_epoch),
      .car_est_rcnt(est_rcnt),
      .car_est_sym(est_sym),
      .car_est_freq(est_freq),
      .out_vld_s5(gate_vld),
      .out_hdr_s5(gate_hdr),
      .out_i_s6(gate_i),
      .out_q_s6(gate_q)
  );

  // sample bits are compared in the cycle after their valid
  reg out_vld_d = 1'b0;
  always @(posedge clk) out_vld_d <= gold_vld;

  always @(*) begin
    if (!init) begin
      assert ({gold_vld, gold_hdr} == {gate_vld, gate_hdr});
      if (out_vld_d) assert ({gold_i, gold_q} == {gate_i, gate_q});
    end
  end

endmodule
