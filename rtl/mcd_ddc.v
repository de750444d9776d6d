module mcd_ddc #(
    parameter integer CH = 0
) (
    clk,
    rst_n,
    in_vld,
    in_i,
    in_q,
    ctl_tok_stb,
    ctl_tok_flush,
    ctl_tok_restart,
    ctl_tok_epoch,
    ctl_gate,
    ctl_freq,
    ctl_cic_r,
    ddc_vld,
    ddc_hdr,
    ddc_i,
    ddc_q
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire in_vld;
  input wire [MCD_IN_W-1:0] in_i;
  input wire [MCD_IN_W-1:0] in_q;

  input wire ctl_tok_stb;
  input wire ctl_tok_flush;
  input wire ctl_tok_restart;
  input wire [MCD_EPOCH_W-1:0] ctl_tok_epoch;
  input wire ctl_gate;

  input wire [MCD_FREQ_W-1:0] ctl_freq;
  input wire [MCD_CIC_R_W-1:0] ctl_cic_r;

  output wire ddc_vld;
  output reg [MCD_HDR_W-1:0] ddc_hdr;
  output wire [MCD_SW-1:0] ddc_i;
  output wire [MCD_SW-1:0] ddc_q;

  localparam [MCD_CH_W-1:0] CHANNEL = CH[MCD_CH_W-1:0];
  localparam integer FLAGS_W = MCD_EPOCH_W + 3;
  localparam integer MIX_DELAY = MCD_DDC_NCO_LATENCY;
  localparam integer CIC_DELAY = MCD_DDC_NCO_LATENCY + MCD_DDC_MIX_LATENCY;
  localparam integer HDR_DELAY = MCD_DDC_LATENCY - 1;

  // sample take and token decode
  wire ddc_take = in_vld & (~ctl_gate | ctl_tok_stb);
  wire ddc_stb = ddc_take & ctl_tok_stb;
  wire ddc_flush = ddc_stb & ctl_tok_flush;

  reg [MCD_DDC_PHASE_W-1:0] ddc_acc_q;
  reg [MCD_FREQ_W-1:0] ddc_freq_q;
  reg [MCD_CIC_R_W-1:0] ddc_r_q;
  reg [MCD_DDC_SHIFT_W-1:0] ddc_shift_q;
  reg [MCD_EPOCH_W-1:0] ddc_epoch_q;
  reg [MCD_CIC_R_W-1:0] ddc_dphase_q;
  reg ddc_pend_q;

  // a restart alone keeps the epoch, a commit always advances it
  wire ddc_tok = ddc_stb & (~ctl_tok_restart | (ctl_tok_epoch != ddc_epoch_q));

  wire [MCD_DDC_SHIFT_W-1:0] ddc_rom_shift;

  mcd_ddc_shift_rom u_shift_rom (
      .cic_r(ctl_cic_r),
      .data (ddc_rom_shift)
  );

  // A restart without tok keeps the active set. The committed set can already
  // hold a commit that is decided but placed after the restart.
  wire [MCD_FREQ_W-1:0] ddc_freq_new = ddc_tok ? ctl_freq : ddc_freq_q;
  wire [MCD_CIC_R_W-1:0] ddc_r_new = ddc_tok ? ctl_cic_r : ddc_r_q;
  wire [MCD_DDC_SHIFT_W-1:0] ddc_shift_new = ddc_tok ? ddc_rom_shift : ddc_shift_q;
  wire [MCD_EPOCH_W-1:0] ddc_epoch_new = ddc_tok ? ctl_tok_epoch : ddc_epoch_q;
  wire [MCD_DDC_PHASE_W-1:0] ddc_theta = ddc_flush ? {MCD_DDC_PHASE_W{1'b0}} : ddc_acc_q;
  wire [MCD_CIC_R_W-1:0] ddc_dphase = ddc_flush ? {MCD_CIC_R_W{1'b0}} : ddc_dphase_q;
  wire ddc_dec = (ddc_dphase == {MCD_CIC_R_W{1'b0}});
  wire ddc_dphase_wrap = (ddc_dphase == ddc_r_new - 1'b1);

  // phase accumulator and tuner state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_acc_q <= {MCD_DDC_PHASE_W{1'b0}};
      ddc_freq_q <= {MCD_FREQ_W{1'b0}};
      ddc_r_q <= MCD_DDC_R_RESET;
      ddc_shift_q <= {MCD_DDC_SHIFT_W{1'b0}};
      ddc_epoch_q <= {MCD_EPOCH_W{1'b0}};
      ddc_dphase_q <= {MCD_CIC_R_W{1'b0}};
      ddc_pend_q <= 1'b0;
    end else if (ddc_take) begin
      ddc_acc_q <= ddc_theta + ddc_freq_new;
      ddc_freq_q <= ddc_freq_new;
      ddc_r_q <= ddc_r_new;
      ddc_shift_q <= ddc_shift_new;
      ddc_epoch_q <= ddc_epoch_new;
      ddc_dphase_q <= ddc_dphase_wrap ? {MCD_CIC_R_W{1'b0}} : ddc_dphase + 1'b1;
      ddc_pend_q <= ~ddc_dec & (ddc_pend_q | ddc_tok);
    end
  end

  // stage 1
  reg ddc_vld_s1;
  reg ddc_flush_s1;
  reg ddc_dec_s1;
  reg [MCD_DDC_SHIFT_W-1:0] ddc_shift_s1;
  reg [FLAGS_W-1:0] ddc_flags_s1;
  reg [MCD_DDC_USED_W-1:0] ddc_theta_s1;
  reg [MCD_IN_W-1:0] ddc_i_s1;
  reg [MCD_IN_W-1:0] ddc_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_vld_s1 <= 1'b0;
    end else begin
      ddc_vld_s1 <= ddc_take;
    end
  end

  always @(posedge clk) begin
    ddc_flush_s1 <= ddc_flush;
    ddc_dec_s1 <= ddc_dec;
    ddc_shift_s1 <= ddc_shift_new;
    ddc_flags_s1 <= {
      ddc_epoch_new, ddc_stb & ctl_tok_restart, ddc_flush, ddc_dec & (ddc_tok | ddc_pend_q)
    };
    ddc_theta_s1 <= ddc_theta[MCD_DDC_PHASE_W-1-:MCD_DDC_USED_W];
    ddc_i_s1 <= in_i;
    ddc_q_s1 <= in_q;
  end

  // nco
  wire [MCD_DDC_NCO_W-1:0] ddc_cos_s4;
  wire [MCD_DDC_NCO_W-1:0] ddc_sin_s4;

  mcd_ddc_nco #(
      .PHASE_W(MCD_DDC_USED_W),
      .NCO_W  (MCD_DDC_NCO_W)
  ) u_nco (
      .clk(clk),
      .nco_phase(ddc_theta_s1),
      .nco_cos(ddc_cos_s4),
      .nco_sin(ddc_sin_s4)
  );

  // sample delay to the mixer
  reg [MIX_DELAY*MCD_IN_W-1:0] ddc_i_dly;
  reg [MIX_DELAY*MCD_IN_W-1:0] ddc_q_dly;

  always @(posedge clk) begin
    ddc_i_dly <= {ddc_i_dly[(MIX_DELAY-1)*MCD_IN_W-1:0], ddc_i_s1};
    ddc_q_dly <= {ddc_q_dly[(MIX_DELAY-1)*MCD_IN_W-1:0], ddc_q_s1};
  end

  // mixer
  wire [MCD_DDC_MIX_W-1:0] ddc_mix_i_s7;
  wire [MCD_DDC_MIX_W-1:0] ddc_mix_q_s7;

  mcd_ddc_mix #(
      .IN_W (MCD_IN_W),
      .NCO_W(MCD_DDC_NCO_W),
      .OUT_W(MCD_DDC_MIX_W)
  ) u_mix (
      .clk(clk),
      .mix_in_i(ddc_i_dly[(MIX_DELAY-1)*MCD_IN_W+:MCD_IN_W]),
      .mix_in_q(ddc_q_dly[(MIX_DELAY-1)*MCD_IN_W+:MCD_IN_W]),
      .mix_cos(ddc_cos_s4),
      .mix_sin(ddc_sin_s4),
      .mix_out_i(ddc_mix_i_s7),
      .mix_out_q(ddc_mix_q_s7)
  );

  // control delay to the cic
  reg [CIC_DELAY-1:0] ddc_vld_dly;
  reg [CIC_DELAY-1:0] ddc_flush_dly;
  reg [CIC_DELAY-1:0] ddc_dec_dly;
  reg [CIC_DELAY*MCD_DDC_SHIFT_W-1:0] ddc_shift_dly;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_vld_dly <= {CIC_DELAY{1'b0}};
    end else begin
      ddc_vld_dly <= {ddc_vld_dly[CIC_DELAY-2:0], ddc_vld_s1};
    end
  end

  always @(posedge clk) begin
    ddc_flush_dly <= {ddc_flush_dly[CIC_DELAY-2:0], ddc_flush_s1};
    ddc_dec_dly   <= {ddc_dec_dly[CIC_DELAY-2:0], ddc_dec_s1};
    ddc_shift_dly <= {ddc_shift_dly[(CIC_DELAY-1)*MCD_DDC_SHIFT_W-1:0], ddc_shift_s1};
  end

  // cic
  wire [MCD_DDC_SHIFT_W-1:0] ddc_shift_s7 =
      ddc_shift_dly[(CIC_DELAY-1)*MCD_DDC_SHIFT_W+:MCD_DDC_SHIFT_W];

  mcd_ddc_cic u_cic (
      .clk(clk),
      .rst_n(rst_n),
      .cic_vld(ddc_vld_dly[CIC_DELAY-1]),
      .cic_flush(ddc_flush_dly[CIC_DELAY-1]),
      .cic_dec(ddc_dec_dly[CIC_DELAY-1]),
      .cic_shift(ddc_shift_s7),
      .cic_in_i(ddc_mix_i_s7),
      .cic_in_q(ddc_mix_q_s7),
      .cic_out_vld(ddc_vld),
      .cic_out_i(ddc_i),
      .cic_out_q(ddc_q)
  );

  // header flags follow the sample to the output
  reg [(HDR_DELAY-1)*FLAGS_W-1:0] ddc_flags_dly;
  wire [FLAGS_W-1:0] ddc_flags_out = ddc_flags_dly[(HDR_DELAY-2)*FLAGS_W+:FLAGS_W];

  always @(posedge clk) begin
    ddc_flags_dly <= {ddc_flags_dly[(HDR_DELAY-2)*FLAGS_W-1:0], ddc_flags_s1};
    ddc_hdr <= {CHANNEL, ddc_flags_out[FLAGS_W-1:3], 1'b0, ddc_flags_out[2:0]};
  end

endmodule
