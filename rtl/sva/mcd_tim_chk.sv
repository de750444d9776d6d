module mcd_tim_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer LANE = 0,
    parameter integer AW = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    clk,
    rst_n,
    chflt_vld,
    chflt_hdr,
    ctl_mod,
    ctl_mf_load_vld,
    ctl_mf_load_ch,
    ctl_mf_load_rolloff,
    ctl_mf_load_lane,
    tim_vld,
    tim_hdr,
    tim_vld_s1,
    tim_ch_s1,
    tim_tok_s1,
    tim_flush_s1,
    tim_emit_s1,
    tim_ontime_s1,
    tim_hold_s1,
    tim_apply_s1,
    tim_rel_s1,
    tim_sps_s1,
    tim_ltag_s1,
    tim_tag_s1,
    tim_acq_s1,
    tim_trk_s1,
    tim_ontime_s3,
    tim_gear_s3,
    tim_step_we,
    tim_step_waddr,
    tim_emit_s3,
    tim_ch_s3,
    tim_mid_we_s5,
    tim_ch_s5,
    tim_ontime_s8,
    tim_ch_s8,
    tim_int_rdata,
    tim_off_s8
);

  `include "mcd_defs.vh"
  `include "mcd_tim_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic chflt_vld;
  input logic [MCD_HDR_W-1:0] chflt_hdr;
  input logic [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;
  input logic ctl_mf_load_vld;
  input logic [MCD_CH_W-1:0] ctl_mf_load_ch;
  input logic [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  input logic [MCD_LANE_W-1:0] ctl_mf_load_lane;
  input logic tim_vld;
  input logic [MCD_HDR_W-1:0] tim_hdr;
  input logic tim_vld_s1;
  input logic [AW-1:0] tim_ch_s1;
  input logic tim_tok_s1;
  input logic tim_flush_s1;
  input logic tim_emit_s1;
  input logic tim_ontime_s1;
  input logic tim_hold_s1;
  input logic tim_apply_s1;
  input signed [MCD_TIM_POS_W-1:0] tim_rel_s1;
  input logic [MCD_SPS_W-1:0] tim_sps_s1;
  input logic [MCD_TIM_TAG_W-1:0] tim_ltag_s1;
  input logic [MCD_TIM_TAG_W-1:0] tim_tag_s1;
  input logic [MCD_TIM_CODE_W-1:0] tim_acq_s1;
  input logic [MCD_TIM_CODE_W-1:0] tim_trk_s1;
  input logic tim_ontime_s3;
  input logic [MCD_TIM_CODE_W-1:0] tim_gear_s3;
  input logic tim_step_we;
  input logic [AW-1:0] tim_step_waddr;
  input logic tim_emit_s3;
  input logic [AW-1:0] tim_ch_s3;
  input logic tim_mid_we_s5;
  input logic [AW-1:0] tim_ch_s5;
  input logic tim_ontime_s8;
  input logic [AW-1:0] tim_ch_s8;
  input signed [MCD_TIM_INT_W-MCD_TIM_INT_CLAMP_SHIFT+1:0] tim_int_rdata;
  input signed [MCD_TIM_INT_W-MCD_TIM_INT_CLAMP_SHIFT+1:0] tim_off_s8;

  localparam integer N = NUM_CHANNELS;
  localparam logic signed [MCD_TIM_POS_W-1:0] ONE = 1 <<< MCD_TIM_POS_FRAC;
  localparam integer LOOP_LAST = MCD_TIM_LOOP_CYCLES - 1;

  // input side
  wire [AW-1:0] in_ch = chflt_hdr[MCD_HDR_CH_LSB+:AW];
  wire [3:0] in_epoch = chflt_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
  wire in_tok = chflt_hdr[MCD_HDR_TOK];
  wire [AW-1:0] s1_ch = tim_ch_s1;

  logic [3:0] epoch_in[N];
  logic [N-1:0] seen_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_in <= '0;
    end else if (chflt_vld && in_tok) begin
      seen_in[in_ch]  <= 1'b1;
      epoch_in[in_ch] <= in_epoch;
    end
  end

  a_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      chflt_vld && seen_in[in_ch] && !in_tok |-> in_epoch == epoch_in[in_ch])
  else
    $error(
        "mcd_tim: input epoch %0d of channel %0d is not the active %0d",
        in_epoch,
        in_ch,
        epoch_in[in_ch]
    );

  a_in_first_tok :
  assert property (@(posedge clk) disable iff (!rst_n)
      chflt_vld && !seen_in[in_ch] |-> in_tok && chflt_hdr[MCD_HDR_FLUSH])
  else $error("mcd_tim: first item of channel %0d is not a flushing token", in_ch);

  // an item left on the input in a reset cycle is no transfer, so the last
  // item is taken from a flop that reset clears rather than from $past
  logic last_vld;
  logic [AW-1:0] last_ch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_vld <= 1'b0;
    end else begin
      last_vld <= chflt_vld;
      last_ch  <= in_ch;
    end
  end

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) chflt_vld && last_vld |-> in_ch != last_ch)
  else $error("mcd_tim: channel %0d items in consecutive cycles", in_ch);

  // output side
  wire [AW-1:0] out_ch = tim_hdr[MCD_HDR_CH_LSB+:AW];
  wire [3:0] out_epoch = tim_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
  wire out_tok = tim_hdr[MCD_HDR_TOK];
  wire out_flush = tim_hdr[MCD_HDR_FLUSH];
  wire out_ontime = tim_hdr[MCD_HDR_ONTIME];

  logic [3:0] epoch_out[N];
  logic [N-1:0] seen_out;
  logic [N-1:0] last_ontime;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_out <= '0;
    end else if (tim_vld) begin
      last_ontime[out_ch] <= out_ontime;
      if (out_tok || out_flush) begin
        seen_out[out_ch]  <= 1'b1;
        epoch_out[out_ch] <= out_epoch;
      end
    end
  end

  a_out_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld && seen_out[out_ch] && !out_tok |-> out_epoch == epoch_out[out_ch])
  else
    $error(
        "mcd_tim: output epoch %0d of channel %0d is not the active %0d",
        out_epoch,
        out_ch,
        epoch_out[out_ch]
    );

  a_out_tok_ontime :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld && (out_tok || out_flush) |-> out_ontime)
  else $error("mcd_tim: token or flush of channel %0d leaves on a mid item", out_ch);

  a_out_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld && seen_out[out_ch] && !out_flush |-> out_ontime != last_ontime[out_ch])
  else $error("mcd_tim: channel %0d output does not alternate on-time and mid", out_ch);

  // position nco
  wire [MCD_TIM_INT_W-1:0] nom30 = MCD_TIM_INT_W'(tim_sps_s1) << MCD_TIM_NOM30_SHIFT;
  wire [MCD_TIM_INT_W-1:0] lo30 = nom30 - (nom30 >> MCD_TIM_CLAMP_SHIFT);
  wire signed [MCD_TIM_POS_W-1:0] lo24 = MCD_TIM_POS_W'(lo30 >> MCD_TIM_LOOP_SHIFT);

  a_owed_cannot_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld_s1 && !tim_flush_s1 && tim_hold_s1 |-> tim_rel_s1 + lo24 >= ONE)
  else
    $error("mcd_tim: channel %0d step not landed before an input that can host its strobe", s1_ch);

  a_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld_s1 && !tim_flush_s1 && !tim_hold_s1 |-> tim_rel_s1 >= 0)
  else $error("mcd_tim: channel %0d passed over a strobe", s1_ch);

  a_ontime_step_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_emit_s1 && tim_ontime_s1 && !tim_flush_s1 |-> tim_apply_s1 || tim_ltag_s1 == tim_tag_s1)
  else $error("mcd_tim: channel %0d on-time strobe before the previous step landed", s1_ch);

  // loop closes a fixed 8 cycles after the input of the on-time strobe
  a_loop_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_emit_s1 && tim_ontime_s1 |-> ##LOOP_LAST tim_step_we && tim_step_waddr == $past(
      s1_ch, LOOP_LAST
  ))
  else $error("mcd_tim: step write not 8 cycles after its on-time strobe");

  a_loop_only_ontime :
  assert property (@(posedge clk) disable iff (!rst_n) tim_step_we |-> $past(
      tim_emit_s1 && tim_ontime_s1, LOOP_LAST
  ))
  else $error("mcd_tim: step write without an on-time strobe");

  // on-time strobes of one channel at least 8 cycles apart
  logic [ 31:0] cycle;
  logic [ 31:0] last_strobe [N];
  logic [N-1:0] strobe_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      strobe_seen <= '0;
    end else begin
      cycle <= cycle + 1;
      if (tim_emit_s1 && tim_ontime_s1) begin
        strobe_seen[s1_ch] <= 1'b1;
        last_strobe[s1_ch] <= cycle;
      end
    end
  end

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_emit_s1 && tim_ontime_s1 && !tim_flush_s1 && strobe_seen[s1_ch] |->
      cycle - last_strobe[s1_ch] >= 8)
  else $error("mcd_tim: channel %0d on-time strobes closer than 8 cycles", s1_ch);

  // a mid-context write in the cycle of the read is forwarded, one a cycle
  // later would be missed
  a_mid_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) tim_mid_we_s5 |-> !($past(
      tim_emit_s3
  ) && $past(
      tim_ch_s3
  ) == tim_ch_s5))
  else $error("mcd_tim: channel %0d mid context written a cycle after its read", tim_ch_s5);

  // loop code of each on-time strobe, from the checker's own strobe count,
  // roll-off class and modulation
  logic [N-1:0] narrow_pend;
  logic [N-1:0] narrow_act;
  int unsigned ontime_count[N];
  logic [MCD_TIM_CODE_W-1:0] gear_exp_s2;
  logic [MCD_TIM_CODE_W-1:0] gear_exp_s3;

  wire [MCD_MOD_W-1:0] mod_s1 = ctl_mod[s1_ch*MCD_MOD_W+:MCD_MOD_W];
  wire narrow_s1 = tim_tok_s1 ? narrow_pend[s1_ch] && mod_s1 == MCD_MOD_8PSK : narrow_act[s1_ch];
  wire [31:0] count_s1 = tim_flush_s1 ? 0 : ontime_count[s1_ch];
  wire [MCD_TIM_CODE_W:0] trk_up_s1 = tim_trk_s1 + 2;
  wire fine_s1 = narrow_s1 && count_s1 >= MCD_TIM_FINE_SYMBOLS;
  wire [MCD_TIM_CODE_W-1:0] gear_s1 = fine_s1 ? (trk_up_s1 > 15 ? 4'd15 : trk_up_s1[3:0]) :
      count_s1 >= MCD_TIM_ACQ_SYMBOLS ? tim_trk_s1 : tim_acq_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow_pend <= '0;
      narrow_act  <= '0;
    end else begin
      if (ctl_mf_load_vld && ctl_mf_load_lane == LANE)
        narrow_pend[ctl_mf_load_ch[AW-1:0]] <= ctl_mf_load_rolloff < MCD_TIM_NARROW_BELOW;
      if (tim_vld_s1 && tim_tok_s1) narrow_act[s1_ch] <= narrow_s1;
      if (tim_emit_s1 && tim_ontime_s1) ontime_count[s1_ch] <= count_s1 + 1;
    end
  end

  always_ff @(posedge clk) begin
    gear_exp_s2 <= gear_s1;
    gear_exp_s3 <= gear_exp_s2;
  end

  a_gear :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ontime_s3 |-> tim_gear_s3 == gear_exp_s3)
  else $error("mcd_tim: loop code %0d, expected %0d", tim_gear_s3, gear_exp_s3);

  // integrator at the shift, against the checker's own sum of the integrator
  // reads before it
  localparam int SUM_FROM = MCD_TIM_FINE_SYMBOLS - (1 << MCD_TIM_MEAN_LOG);

  wire ontime_emit_s1 = tim_emit_s1 && tim_ontime_s1;
  wire sum_on_s1 = count_s1 >= SUM_FROM && count_s1 < MCD_TIM_FINE_SYMBOLS;
  wire load_s1 = fine_s1 && count_s1 == MCD_TIM_FINE_SYMBOLS;

  // valid, load, first and on, one nibble per cycle from 2 to 8
  logic [4*LOOP_LAST-1:0] int_pipe;
  longint int_sum[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) int_pipe <= '0;
    else
      int_pipe <= {
        int_pipe[4*LOOP_LAST-5:0], ontime_emit_s1, load_s1, count_s1 == SUM_FROM, sum_on_s1
      };
  end

  wire [3:0] int_s8 = int_pipe[4*LOOP_LAST-1-:4];
  logic signed [63:0] int_mean_s8;

  assign int_mean_s8 = int_sum[tim_ch_s8] >>> MCD_TIM_MEAN_LOG;

  always_ff @(posedge clk) begin
    if (tim_ontime_s8 && int_s8[0])
      int_sum[tim_ch_s8] <= (int_s8[1] ? 0 : int_sum[tim_ch_s8]) + longint'(tim_int_rdata);
  end

  a_int_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ontime_s8 == int_s8[3])
  else $error("mcd_tim: on-time strobe out of step with the checker at cycle 8");

  a_int_load :
  assert property (@(posedge clk) disable iff (!rst_n) tim_ontime_s8 && int_s8[2] |->
      longint'(tim_off_s8) == int_mean_s8)
  else
    $error(
        "mcd_tim: channel %0d integrator offset %0d at the shift, expected the mean %0d",
        tim_ch_s8,
        tim_off_s8,
        int_mean_s8
    );

endmodule

bind mcd_tim mcd_tim_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .LANE(LANE)
) u_tim_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chflt_vld(chflt_vld),
    .chflt_hdr(chflt_hdr),
    .ctl_mod(ctl_mod),
    .ctl_mf_load_vld(ctl_mf_load_vld),
    .ctl_mf_load_ch(ctl_mf_load_ch),
    .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
    .ctl_mf_load_lane(ctl_mf_load_lane),
    .tim_vld(tim_vld),
    .tim_hdr(tim_hdr),
    .tim_vld_s1(tim_vld_s1),
    .tim_ch_s1(tim_ch_s1),
    .tim_tok_s1(tim_tok_s1),
    .tim_flush_s1(tim_flush_s1),
    .tim_emit_s1(tim_emit_s1),
    .tim_ontime_s1(tim_ontime_s1),
    .tim_hold_s1(tim_hold_s1),
    .tim_apply_s1(tim_apply_s1),
    .tim_rel_s1(tim_rel_s1),
    .tim_sps_s1(tim_sps_s1),
    .tim_ltag_s1(tim_ltag_s1),
    .tim_tag_s1(tim_tag_s1),
    .tim_acq_s1(tim_acq_s1),
    .tim_trk_s1(tim_trk_s1),
    .tim_ontime_s3(u_loop.tim_ontime_s3),
    .tim_gear_s3(u_loop.tim_gear_s3),
    .tim_step_we(tim_step_we),
    .tim_step_waddr(tim_step_waddr),
    .tim_emit_s3(tim_emit_s3),
    .tim_ch_s3(tim_ch_s3),
    .tim_mid_we_s5(tim_mid_we_s5),
    .tim_ch_s5(tim_ch_s5),
    .tim_ontime_s8(u_loop.tim_ontime_s8),
    .tim_ch_s8(u_loop.tim_ch_s8),
    .tim_int_rdata(u_loop.tim_int_rdata),
    .tim_off_s8(u_loop.tim_off_s8)
);
