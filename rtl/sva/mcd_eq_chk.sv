module mcd_eq_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer CH_AW = 3,
    parameter integer SLOT_AW = 5
) (
    clk,
    rst_n,
    mf_vld,
    mf_hdr,
    eq_vld,
    eq_hdr,
    eq_i,
    eq_q,
    eq_mf_i,
    eq_mf_q,
    car_fb_vld,
    car_fb_ch,
    fb_due_s4,
    fb_match_s4,
    fb_tag_s4,
    fb_rcnt_s4,
    gctx_we,
    gctx_waddr,
    gctx_re,
    gctx_raddr,
    agc_err_we,
    agc_err_waddr,
    agc_err_re,
    agc_err_raddr,
    ctx_we,
    ctx_waddr,
    ctx_re,
    ctx_raddr,
    fb_we,
    fb_waddr,
    cma_we,
    cma_waddr,
    slot_re,
    slot_raddr,
    kept_we,
    kept_waddr,
    kept_re,
    kept_raddr
);

  `include "mcd_defs.vh"
  `include "mcd_eq_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic mf_vld;
  input logic [MCD_HDR_W-1:0] mf_hdr;
  input logic eq_vld;
  input logic [MCD_HDR_W-1:0] eq_hdr;
  input logic [MCD_SW-1:0] eq_i;
  input logic [MCD_SW-1:0] eq_q;
  input logic [MCD_SW-1:0] eq_mf_i;
  input logic [MCD_SW-1:0] eq_mf_q;
  input logic car_fb_vld;
  input logic [MCD_CH_W-1:0] car_fb_ch;

  input logic fb_due_s4;
  input logic fb_match_s4;
  input logic [MCD_FB_SYM_W-1:0] fb_tag_s4;
  input logic [MCD_RCNT_W-1:0] fb_rcnt_s4;

  input logic gctx_we;
  input logic [CH_AW-1:0] gctx_waddr;
  input logic gctx_re;
  input logic [CH_AW-1:0] gctx_raddr;
  input logic agc_err_we;
  input logic [CH_AW-1:0] agc_err_waddr;
  input logic agc_err_re;
  input logic [CH_AW-1:0] agc_err_raddr;
  input logic ctx_we;
  input logic [CH_AW-1:0] ctx_waddr;
  input logic ctx_re;
  input logic [CH_AW-1:0] ctx_raddr;
  input logic fb_we;
  input logic [SLOT_AW-1:0] fb_waddr;
  input logic cma_we;
  input logic [SLOT_AW-1:0] cma_waddr;
  input logic slot_re;
  input logic [SLOT_AW-1:0] slot_raddr;
  input logic kept_we;
  input logic [CH_AW-1:0] kept_waddr;
  input logic kept_re;
  input logic [CH_AW-1:0] kept_raddr;

  localparam int N = NUM_CHANNELS;

  // cleared by a testbench that provokes a feedback fault on purpose
  bit fb_tag_fatal = 1'b1;
  int unsigned fb_tag_errors = 0;
  int unsigned fb_drops = 0;

  wire [CH_AW-1:0] in_ch = mf_hdr[MCD_HDR_CH_LSB+:CH_AW];
  wire in_tok = mf_hdr[MCD_HDR_TOK];
  wire in_flush = mf_hdr[MCD_HDR_FLUSH];
  wire in_ontime = mf_hdr[MCD_HDR_ONTIME];
  wire [3:0] in_epoch = mf_hdr[MCD_HDR_EPOCH_LSB+:4];

  // channel state seen at the input
  logic [3:0] act_epoch[N];
  logic act_known[N];
  logic [7:0] sym_count[N];
  longint unsigned last_ontime[N];
  logic ontime_seen[N];
  logic item_seen[N];
  logic last_was_ontime[N];
  longint unsigned cycle;
  logic prev_vld;
  logic [CH_AW-1:0] prev_ch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      prev_vld <= 1'b0;
      prev_ch <= '0;
      for (int c = 0; c < N; c++) begin
        act_known[c] <= 1'b0;
        act_epoch[c] <= '0;
        ontime_seen[c] <= 1'b0;
        item_seen[c] <= 1'b0;
        last_was_ontime[c] <= 1'b0;
        last_ontime[c] <= 0;
        sym_count[c] <= '0;
      end
    end else begin
      cycle <= cycle + 1;
      prev_vld <= mf_vld;
      prev_ch <= in_ch;
      if (mf_vld) begin
        item_seen[in_ch] <= 1'b1;
        last_was_ontime[in_ch] <= in_ontime;
        if (in_tok) begin
          act_known[in_ch] <= 1'b1;
          act_epoch[in_ch] <= in_epoch;
        end
        if (in_ontime) begin
          ontime_seen[in_ch] <= 1'b1;
          last_ontime[in_ch] <= cycle;
          sym_count[in_ch]   <= (in_flush ? 8'd0 : sym_count[in_ch]) + 8'd1;
        end else if (in_flush) begin
          sym_count[in_ch] <= 8'd0;
        end
      end
    end
  end

  // expected feedback tag at stage 4, the count wraps so remember four symbols
  logic due_seen[N];
  logic [7:0] want_tag_pipe[4];
  logic due_pipe[4];
  wire [7:0] in_sym = in_flush ? 8'd0 : sym_count[in_ch];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 4; s++) begin
        due_pipe[s] <= 1'b0;
        want_tag_pipe[s] <= '0;
      end
    end else begin
      due_pipe[0] <= mf_vld && in_ontime && !in_flush && (sym_count[in_ch] >= 8'(MCD_FB_DELAY) ||
          due_seen[in_ch]);
      want_tag_pipe[0] <= in_sym - 8'(MCD_FB_DELAY);
      for (int s = 1; s < 4; s++) begin
        due_pipe[s] <= due_pipe[s-1];
        want_tag_pipe[s] <= want_tag_pipe[s-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) due_seen[c] <= 1'b0;
    end else if (mf_vld && in_flush) begin
      due_seen[in_ch] <= 1'b0;
    end else if (mf_vld && in_ontime && sym_count[in_ch] >= 8'(MCD_FB_DELAY)) begin
      due_seen[in_ch] <= 1'b1;
    end
  end

  logic [15:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 16'hFFFF) since_reset <= since_reset + 1'b1;
  end

  // item rules at the input
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_vld |-> in_tok || (act_known[in_ch] && in_epoch == act_epoch[in_ch]))
  else
    $error(
        "mcd_eq: item of channel %0d with epoch %0d, active epoch %0d",
        in_ch,
        in_epoch,
        act_epoch[in_ch]
    );

  a_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) mf_vld && prev_vld |-> in_ch != prev_ch)
  else $error("mcd_eq: channel %0d in consecutive cycles", in_ch);

  a_symbol_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_vld && in_ontime && !in_flush && ontime_seen[in_ch] |->
      cycle - last_ontime[in_ch] >= MCD_MIN_SPACING)
  else
    $error("mcd_eq: on-time items of channel %0d closer than %0d cycles", in_ch, MCD_MIN_SPACING);

  a_flush_ontime :
  assert property (@(posedge clk) disable iff (!rst_n) mf_vld && in_flush |-> in_ontime)
  else $error("mcd_eq: flush on an item that is not on time");

  // the halves of the filter and of the tap update rely on this order
  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_vld && !in_flush && item_seen[in_ch] |-> in_ontime != last_was_ontime[in_ch])
  else $error("mcd_eq: channel %0d items do not alternate between on-time and other", in_ch);

  // fixed latency, header unchanged
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset > 16'(MCD_EQ_LATENCY) |-> eq_vld == $past(
      mf_vld, MCD_EQ_LATENCY
  ))
  else $error("mcd_eq: output valid does not follow the input by %0d cycles", MCD_EQ_LATENCY);

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset > 16'(MCD_EQ_LATENCY) && eq_vld |-> eq_hdr == $past(
      mf_hdr, MCD_EQ_LATENCY
  ))
  else $error("mcd_eq: output header differs from the input header");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) eq_vld |-> !$isunknown(
      {eq_hdr, eq_i, eq_q, eq_mf_i, eq_mf_q}
  ))
  else $error("mcd_eq: unknown output");

  // feedback
  a_fb_channel :
  assert property (@(posedge clk) disable iff (!rst_n) car_fb_vld |-> car_fb_ch < N)
  else $error("mcd_eq: feedback for channel %0d", car_fb_ch);

  a_fb_due :
  assert property (@(posedge clk) disable iff (!rst_n) fb_due_s4 == due_pipe[3])
  else $error("mcd_eq: update schedule differs from the symbol count");

  a_fb_known :
  assert property (@(posedge clk) disable iff (!rst_n) due_pipe[3] |-> !$isunknown(
      {fb_tag_s4, fb_rcnt_s4}
  ))
  else $error("mcd_eq: feedback slot unknown at symbol %0d", want_tag_pipe[3] + 8'(MCD_FB_DELAY));

  // a word of the same restart must be the one of symbol k - 4
  a_fb_tag :
  assert property (@(posedge clk) disable iff (!rst_n) due_pipe[3] && fb_match_s4 |->
      fb_tag_s4 == want_tag_pipe[3])
  else begin
    fb_tag_errors++;
    if (fb_tag_fatal)
      $error(
          "mcd_eq: feedback slot holds tag %0d, symbol %0d expected", fb_tag_s4, want_tag_pipe[3]
      );
  end

  always_ff @(posedge clk) begin
    if (rst_n && due_pipe[3] && fb_match_s4 === 1'b0) fb_drops++;
  end

  // A read that meets a write to its word returns x. Reads are made only for
  // items that can use the word, so every such meeting is a fault.
  a_gctx_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(gctx_we && gctx_re && gctx_waddr == gctx_raddr));
  a_agc_err_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(agc_err_we && agc_err_re && agc_err_waddr == agc_err_raddr));
  a_ctx_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ctx_we && ctx_re && ctx_waddr == ctx_raddr));
  a_fb_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fb_we && slot_re && fb_waddr == slot_raddr));
  a_cma_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cma_we && slot_re && cma_waddr == slot_raddr));
  a_kept_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(kept_we && kept_re && kept_waddr == kept_raddr));

endmodule

bind mcd_eq mcd_eq_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .CH_AW(CH_AW),
    .SLOT_AW(SLOT_AW)
) u_mcd_eq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mf_vld(mf_vld),
    .mf_hdr(mf_hdr),
    .eq_vld(eq_vld),
    .eq_hdr(eq_hdr),
    .eq_i(eq_i),
    .eq_q(eq_q),
    .eq_mf_i(eq_mf_i),
    .eq_mf_q(eq_mf_q),
    .car_fb_vld(car_fb_vld),
    .car_fb_ch(car_fb_ch),
    .fb_due_s4(eq_fb_due_s4),
    .fb_match_s4(eq_fb_match_s4),
    .fb_tag_s4(eq_fb_tag_s4),
    .fb_rcnt_s4(eq_fb_rcnt_s4),
    .gctx_we(eq_vld_s1),
    .gctx_waddr(eq_idx_s1),
    .gctx_re(eq_gctx_re_s0),
    .gctx_raddr(eq_idx_s0),
    .agc_err_we(eq_agc_err_we_s5),
    .agc_err_waddr(eq_idx_s5),
    .agc_err_re(eq_agc_err_re_s0),
    .agc_err_raddr(eq_idx_s0),
    .ctx_we(eq_vld_s8),
    .ctx_waddr(eq_idx_s8),
    .ctx_re(eq_ctx_re_s6),
    .ctx_raddr(eq_idx_s6),
    .fb_we(eq_fb_vld_r),
    .fb_waddr(eq_fb_waddr),
    .cma_we(eq_cma_we),
    .cma_waddr(eq_cma_waddr),
    .slot_re(eq_slot_re_s3),
    .slot_raddr(eq_slot_raddr_s3),
    .kept_we(eq_kept_we_s11),
    .kept_waddr(eq_idx_s11),
    .kept_re(eq_kept_re_s10),
    .kept_raddr(eq_idx_s10)
);
