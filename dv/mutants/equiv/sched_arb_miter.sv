module sched_arb_miter (
    input logic clk,
    input logic [7:0] head_vld,
    input logic [63:0] head_ts,
    input logic [7:0] last_grant,
    input logic [7:0] hold_now,
    input logic [7:0] hold_ahead,
    input logic [7:0] ts_now
);

  // reset in the first cycle only
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

  wire gold_vld;
  wire gate_vld;
  wire [4:0] gold_ch;
  wire [4:0] gate_ch;
  wire [7:0] gold_grant;
  wire [7:0] gate_grant;

  mcd_sched_arb #(
      .NUM_CHANNELS(8),
      .TS_W(8),
      .CH_W(5)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .arb_head_vld(head_vld),
      .arb_head_ts(head_ts),
      .arb_last_grant(last_grant),
      .arb_hold_now(hold_now),
      .arb_hold_ahead(hold_ahead),
      .arb_ts_now(ts_now),
      .arb_grant_vld(gold_vld),
      .arb_grant_ch(gold_ch),
      .arb_grant(gold_grant)
  );

  mcd_sched_arb_mutant #(
      .NUM_CHANNELS(8),
      .TS_W(8),
      .CH_W(5)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .arb_head_vld(head_vld),
      .arb_head_ts(head_ts),
      .arb_last_grant(last_grant),
      .arb_hold_now(hold_now),
      .arb_hold_ahead(hold_ahead),
      .arb_ts_now(ts_now),
      .arb_grant_vld(gate_vld),
      .arb_grant_ch(gate_ch),
      .arb_grant(gate_grant)
  );

  always @(*) begin
    if (!init) begin
      assert ({gold_vld, gold_ch, gold_grant} == {gate_vld, gate_ch, gate_grant});
    end
  end

endmodule
