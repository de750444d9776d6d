module sched_fv (
    input wire clk,
    input wire in_valid
);

  `include "mcd_defs.vh"

  localparam integer N = 4;
  localparam integer DEPTH = 8;
  localparam integer OCC_BOUND = 4;
  localparam integer WAIT_BOUND = 12;
  localparam integer CNT_W = 8;

  // reset in the first cycle only
  reg fv_init = 1'b1;
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    fv_init <= 1'b0;
    rst_n   <= !fv_init;
  end

  // channel mix, fixed for the run
  (* anyconst *) reg [N-1:0] cfg_on;
  (* anyconst *) reg [3*N-1:0] cfg_rsel_flat;
  (* anyconst *) reg [6*N-1:0] cfg_phase_flat;
  (* anyconst *) reg [3*N-1:0] cfg_w_flat;
  wire [2:0] cfg_rsel[0:N-1];
  wire [5:0] cfg_phase[0:N-1];
  wire [2:0] cfg_w[0:N-1];

  genvar gc;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_cfg
      assign cfg_rsel[gc] = cfg_rsel_flat[3*gc+:3];
      assign cfg_phase[gc] = cfg_phase_flat[6*gc+:6];
      assign cfg_w[gc] = cfg_w_flat[3*gc+:3];
    end
  endgenerate

  function [6:0] r_of;
    input [2:0] sel;
    case (sel)
      3'd0: r_of = 7'd2;
      3'd1: r_of = 7'd3;
      3'd2: r_of = 7'd4;
      3'd3: r_of = 7'd6;
      3'd4: r_of = 7'd8;
      3'd5: r_of = 7'd16;
      default: r_of = 7'd64;
    endcase
  endfunction

  function [11:0] load_of;
    input [2:0] sel;
    case (sel)
      3'd0: load_of = 12'd2048;
      3'd1: load_of = 12'd1366;
      3'd2: load_of = 12'd1024;
      3'd3: load_of = 12'd683;
      3'd4: load_of = 12'd512;
      3'd5: load_of = 12'd256;
      default: load_of = 12'd64;
    endcase
  endfunction

  wire [13:0] fv_load = (cfg_on[0] ? load_of(
      cfg_rsel[0]
  ) : 12'd0) + (cfg_on[1] ? load_of(
      cfg_rsel[1]
  ) : 12'd0) + (cfg_on[2] ? load_of(
      cfg_rsel[2]
  ) : 12'd0) + (cfg_on[3] ? load_of(
      cfg_rsel[3]
  ) : 12'd0);

  integer c;
  integer k;
  always @(*) begin
`ifdef SCHED_FV_MIX11
    // fault-11 mix, no-slack channels on the highest numbers
    assume (cfg_on == 4'b1111);
    assume (cfg_rsel[0] == 3'd6 && cfg_w[0] == 3'd2);
    assume (cfg_rsel[1] == 3'd4 && cfg_w[1] == 3'd2);
    assume (cfg_rsel[2] == 3'd2 && cfg_w[2] == 3'd2);
    assume (cfg_rsel[3] == 3'd0 && cfg_w[3] == 3'd4);
`endif
    assume (fv_load <= MCD_LOAD_LIMIT);
    for (c = 0; c < N; c = c + 1) begin
      assume (cfg_rsel[c] <= 3'd6);
      assume (cfg_phase[c] < r_of(cfg_rsel[c]));
      assume (cfg_w[c] >= 3'd2);
      assume (r_of(cfg_rsel[c]) * cfg_w[c] >= MCD_MIN_SPACING);
    end
  end

  // tuner-like streams, one item every R accepted samples
  reg [5:0] fv_div[0:N-1];
  reg [N-1:0] fv_started;
  reg [CNT_W-1:0] fv_pushes[0:N-1];
  reg [N-1:0] ddc_vld;
  reg [N*MCD_HDR_W-1:0] ddc_hdr;
  reg [N*MCD_SW-1:0] ddc_i;
  reg [N*MCD_SW-1:0] ddc_q;
  reg [N*MCD_HOLD_W-1:0] ctl_hold_w;

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      ddc_vld[c] = rst_n && in_valid && cfg_on[c] && (fv_div[c] == cfg_phase[c]);
      ddc_hdr[c*MCD_HDR_W+:MCD_HDR_W] = {
        c[MCD_CH_W-1:0], 4'd1, 2'b00, !fv_started[c], !fv_started[c]
      };
      ddc_i[c*MCD_SW+:MCD_SW] = {{(MCD_SW - CNT_W) {1'b0}}, fv_pushes[c]};
      ddc_q[c*MCD_SW+:MCD_SW] = {MCD_SW{1'b0}};
      ctl_hold_w[c*MCD_HOLD_W+:MCD_HOLD_W] = cfg_w[c];
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < N; c = c + 1) begin
      if (!rst_n) begin
        fv_div[c] <= 6'd0;
        fv_pushes[c] <= {CNT_W{1'b0}};
        fv_started[c] <= 1'b0;
      end else if (in_valid) begin
        fv_div[c] <= (fv_div[c] == r_of(cfg_rsel[c]) - 1) ? 6'd0 : fv_div[c] + 1'b1;
        if (ddc_vld[c]) begin
          fv_pushes[c]  <= fv_pushes[c] + 1'b1;
          fv_started[c] <= 1'b1;
        end
      end
    end
  end

  wire sched_vld;
  wire [MCD_HDR_W-1:0] sched_hdr;
  wire [MCD_SW-1:0] sched_i;
  wire [MCD_SW-1:0] sched_q;
  wire [N-1:0] sched_ovf;

  mcd_sched #(
      .NUM_CHANNELS(N),
      .NUM_LANES(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ctl_lane({N{1'b0}}),
      .ctl_hold_w(ctl_hold_w),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .sched_ovf(sched_ovf)
  );

  // reference bookkeeping from the ports, grants seen two cycles late
  wire [MCD_CH_W-1:0] out_ch = sched_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  reg [CNT_W-1:0] fv_outs[0:N-1];
  reg [CNT_W-1:0] fv_push_d1[0:N-1];
  reg [CNT_W-1:0] fv_push_d2[0:N-1];
  reg [6:0] fv_hist[0:N-1];
  reg [N-1:0] fv_first_out;
  reg [4:0] fv_wait[0:N-1];
  reg [N-1:0] fv_elig;
  reg [2:0] fv_n7;
  reg [2:0] fv_weff;
  reg [CNT_W-1:0] fv_pend;

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      fv_n7 = 3'd0;
      for (k = 0; k < 7; k = k + 1) fv_n7 = fv_n7 + fv_hist[c][k];
      fv_weff = fv_first_out[c] ? cfg_w[c] : 3'd7;
      fv_pend = fv_push_d2[c] - fv_outs[c];
      fv_elig[c] = (fv_pend != 0) && !fv_hist[c][0] && (fv_n7 < fv_weff);
    end
  end

  reg fv_past = 1'b0;
  always @(posedge clk) begin
    if (rst_n) fv_past <= 1'b1;
    for (c = 0; c < N; c = c + 1) begin
      if (!rst_n) begin
        fv_outs[c] <= {CNT_W{1'b0}};
        fv_push_d1[c] <= {CNT_W{1'b0}};
        fv_push_d2[c] <= {CNT_W{1'b0}};
        fv_hist[c] <= 7'd0;
        fv_first_out[c] <= 1'b0;
        fv_wait[c] <= 5'd0;
      end else begin
        fv_push_d1[c] <= fv_pushes[c];
        fv_push_d2[c] <= fv_push_d1[c];
        fv_hist[c] <= {fv_hist[c][5:0], sched_vld && (out_ch == c)};
        if (sched_vld && out_ch == c) begin
          fv_outs[c] <= fv_outs[c] + 1'b1;
          fv_first_out[c] <= 1'b1;
          fv_wait[c] <= 5'd0;
        end else if (fv_push_d2[c] != fv_outs[c]) begin
          fv_wait[c] <= fv_wait[c] + 1'b1;
        end else begin
          fv_wait[c] <= 5'd0;
        end
      end
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n && fv_past) begin
      for (c = 0; c < N; c = c + 1) begin
        // nothing dropped, lost or duplicated, and in order
        assert (!sched_ovf[c]);
        if (sched_vld && out_ch == c) begin
          assert (fv_push_d2[c] != fv_outs[c]);
          assert (sched_i[CNT_W-1:0] == fv_outs[c]);
          assert (fv_elig[c]);
        end
        // lag and wait bounds
        assert (fv_pushes[c] - fv_outs[c] <= OCC_BOUND + 3);
        assert (fv_wait[c] <= WAIT_BOUND);
      end
      assert (out_ch < N || !sched_vld);
      // never idle while a channel is eligible
      if (fv_elig != {N{1'b0}}) assert (sched_vld);
    end
  end

endmodule
