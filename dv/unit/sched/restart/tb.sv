module tb;

  `include "mcd_defs.vh"
  `include "mcd_ctl_defs.vh"
  `include "mcd_ddc_defs.vh"
  `include "mcd_chflt_defs.vh"
  `include "mcd_tim_defs.vh"
  `include "mcd_mf_defs.vh"
  `include "mcd_eq_defs.vh"
  `include "mcd_car_defs.vh"
  `include "mcd_demap_defs.vh"

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer L = `MCD_NUM_LANES;
  localparam integer TUNER = N - 1;
  localparam integer LOADS = 4;
  localparam integer FAST_R = 4;
  localparam integer SLOW_R = 32;
  localparam integer HOLD = 2;
  localparam integer RESTART_DELAY = MCD_CTL_ARM_DELAY + 1;
  localparam integer LANE_LATENCY = MCD_DDC_GAIN_LATENCY + CHFLT_LATENCY + MCD_TIM_LATENCY +
      MF_LATENCY + MCD_EQ_LATENCY + CAR_LATENCY + DEMAP_LATENCY;
  localparam integer ATTEMPTS = 1000;
  localparam integer MAX_CYCLES = 200000;
  localparam integer TAIL_CYCLES = 400;

  localparam integer ST_OFF = 0;
  localparam integer ST_RUN = 1;
  localparam integer ST_WAIT = 2;
  localparam integer ST_DROP = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // highest channel from a real tuner
  reg tok_stb = 1'b0;
  reg tok_flush = 1'b0;
  reg tok_restart = 1'b0;
  reg [MCD_EPOCH_W-1:0] tok_epoch = '0;
  reg gate = 1'b1;
  reg [MCD_CIC_R_W-1:0] cic_r = MCD_CIC_R_W'(FAST_R);
  reg [MCD_IN_W-1:0] in_i = '0;
  reg [MCD_IN_W-1:0] in_q = '0;

  wire tuner_vld;
  wire [MCD_HDR_W-1:0] tuner_hdr;
  wire [MCD_SW-1:0] tuner_i;
  wire [MCD_SW-1:0] tuner_q;

  mcd_ddc #(
      .CH(TUNER)
  ) u_tuner (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(1'b1),
      .in_i(in_i),
      .in_q(in_q),
      .ctl_tok_stb(tok_stb),
      .ctl_tok_flush(tok_flush),
      .ctl_tok_restart(tok_restart),
      .ctl_tok_epoch(tok_epoch),
      .ctl_gate(gate),
      .ctl_freq(32'h0400_0000),
      .ctl_cic_r(cic_r),
      .ddc_vld(tuner_vld),
      .ddc_hdr(tuner_hdr),
      .ddc_i(tuner_i),
      .ddc_q(tuner_q)
  );

  // four R = 4 channels beside it, above admitted load
  reg [N-1:0] load_vld = '0;
  reg [N*MCD_HDR_W-1:0] load_hdr = '0;
  reg [N*MCD_SW-1:0] load_i = '0;
  reg [N*MCD_SW-1:0] load_q = '0;

  wire [N-1:0] ddc_vld = {tuner_vld, load_vld[TUNER-1:0]};
  wire [N*MCD_HDR_W-1:0] ddc_hdr = {tuner_hdr, load_hdr[TUNER*MCD_HDR_W-1:0]};
  wire [N*MCD_SW-1:0] ddc_i = {tuner_i, load_i[TUNER*MCD_SW-1:0]};
  wire [N*MCD_SW-1:0] ddc_q = {tuner_q, load_q[TUNER*MCD_SW-1:0]};
  wire [L-1:0] sched_vld;
  wire [L*MCD_HDR_W-1:0] sched_hdr;
  wire [L*MCD_SW-1:0] sched_i;
  wire [L*MCD_SW-1:0] sched_q;
  wire [N-1:0] sched_ovf;

  mcd_sched #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ctl_lane({N{1'b0}}),
      .ctl_hold_w({N{3'(HOLD)}}),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .sched_ovf(sched_ovf)
  );

  // lane units as a fixed-latency pipe, the offer number in place of the soft decisions
  reg [MCD_LLR_WORD_W-1:0] sched_tag = '0;
  reg lane_vld[LANE_LATENCY];
  reg [MCD_HDR_W-1:0] lane_hdr[LANE_LATENCY];
  reg [MCD_LLR_WORD_W-1:0] lane_tag[LANE_LATENCY];
  wire demap_vld = lane_vld[LANE_LATENCY-1];
  wire [MCD_HDR_W-1:0] demap_hdr = lane_hdr[LANE_LATENCY-1];
  reg [N-1:0] ctl_out_drop = '0;
  wire m_axis_tvalid;
  wire [MCD_TDATA_W-1:0] m_axis_tdata;
  wire [MCD_CH_W-1:0] m_axis_tdest;
  wire [MCD_TUSER_W-1:0] m_axis_tuser;
  wire [N-1:0] out_drop;
  wire [N-1:0] out_half;

  always @(posedge clk) begin
    lane_vld[0] <= rst_n && sched_vld[0];
    lane_hdr[0] <= sched_hdr[0+:MCD_HDR_W];
    lane_tag[0] <= sched_tag;
    for (int k = 1; k < LANE_LATENCY; k++) begin
      lane_vld[k] <= rst_n && lane_vld[k-1];
      lane_hdr[k] <= lane_hdr[k-1];
      lane_tag[k] <= lane_tag[k-1];
    end
  end

  mcd_out #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_llr(lane_tag[LANE_LATENCY-1]),
      .demap_lock(1'b0),
      .demap_slip(1'b0),
      .ctl_out_drop(ctl_out_drop),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tdest(m_axis_tdest),
      .m_axis_tuser(m_axis_tuser),
      .out_drop(out_drop),
      .out_half(out_half)
  );

  string test_name;
  bit commits_on;
  int cyc = 0;
  int state = ST_OFF;
  int wait_count = 0;
  bit restart_fly = 0;
  int committed_epoch = 0;
  int strobe_epoch = 0;
  int attempts = 0;
  int restarts = 0;
  bit first_load[LOADS];
  bit restart_load[LOADS];
  bit loads_on = 1;

  // scheduler input
  int offers = 0;
  int accepted_q[$];
  int offered_tok_epoch = 0;
  int lane_epoch = -1;
  bit tok_dropped = 0;
  int drop_cycle = 0;
  int dropped_epoch = 0;
  int toks_accepted = 0;
  int toks_dropped = 0;

  // output port
  int hole_q[$];
  int holes = 0;
  int beats = 0;

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cyc);
    $fatal(1, "TEST FAILED");
  endfunction

  task automatic strobe(bit flush, bit restart, int epoch);
    tok_stb <= 1'b1;
    tok_flush <= flush;
    tok_restart <= restart;
    tok_epoch <= MCD_EPOCH_W'(epoch);
  endtask

  task automatic commit(int ratio);
    committed_epoch = (committed_epoch + 1) % 16;
    strobe_epoch = committed_epoch;
    cic_r <= MCD_CIC_R_W'(ratio);
    strobe(1'b1, 1'b0, committed_epoch);
  endtask

  // token inputs as mcd_ctl drives them
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      tok_stb <= 1'b0;
      in_i <= MCD_IN_W'($urandom);
      in_q <= MCD_IN_W'($urandom);
      ctl_out_drop[TUNER] <= sched_ovf[TUNER];
      if (demap_vld && demap_hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == TUNER && demap_hdr[MCD_HDR_RESTART])
        restart_fly <= 1'b0;
      case (state)
        ST_OFF: begin
          if (cyc == 20) begin
            commit(FAST_R);
            gate  <= 1'b0;
            state <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (sched_ovf[TUNER]) begin
            // the load stops after an overflow that meets a restart still in the lane
            if (!commits_on && restart_fly) loads_on <= 1'b0;
            gate <= 1'b1;
            wait_count <= RESTART_DELAY - 2;
            state <= ST_WAIT;
          end else if (out_drop[TUNER] && !restart_fly) begin
            gate  <= 1'b1;
            state <= ST_DROP;
          end else if (commits_on && !tok_dropped && strobe_epoch == offered_tok_epoch) begin
            if (cic_r == MCD_CIC_R_W'(SLOW_R)) begin
              commit(FAST_R);
            end else if (dut.sched_cnt[TUNER] >= dut.D / 2 && $urandom_range(
                    0, 3
                ) == 0 && attempts < ATTEMPTS) begin
              attempts <= attempts + 1;
              commit(SLOW_R);
            end
          end
        end
        ST_DROP: begin
          if (out_half[TUNER]) begin
            wait_count <= RESTART_DELAY - 2;
            state <= ST_WAIT;
          end
        end
        default: begin
          if (wait_count == 0) begin
            strobe(1'b1, 1'b1, committed_epoch);
            restarts <= restarts + 1;
            restart_fly <= 1'b1;
            gate <= 1'b0;
            state <= ST_RUN;
          end else begin
            wait_count <= wait_count - 1;
          end
        end
      endcase

      for (int c = 0; c < LOADS; c++) begin
        bit v;
        bit [MCD_HDR_W-1:0] hdr;
        v = loads_on && ((cyc + c) % FAST_R == 0);
        hdr = '0;
        hdr[MCD_HDR_CH_LSB+:MCD_CH_W] = MCD_CH_W'(c);
        hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] = 4'd1;
        if (v && !first_load[c]) begin
          hdr[MCD_HDR_TOK] = 1'b1;
          hdr[MCD_HDR_FLUSH] = 1'b1;
          first_load[c] = 1'b1;
        end
        // a load channel restarts on its next offer, so that it keeps loading the lane
        if (sched_ovf[c]) restart_load[c] = 1'b1;
        if (v && restart_load[c]) begin
          hdr[MCD_HDR_FLUSH] = 1'b1;
          hdr[MCD_HDR_RESTART] = 1'b1;
          restart_load[c] = 1'b0;
        end
        load_vld[c] <= v;
        load_hdr[c*MCD_HDR_W+:MCD_HDR_W] <= hdr;
        load_i[c*MCD_SW+:MCD_SW] <= MCD_SW'($urandom);
        load_q[c*MCD_SW+:MCD_SW] <= MCD_SW'($urandom);
      end
    end
  end

  // offers of the tuner, accepted or dropped
  always @(negedge clk) begin
    if (rst_n && tuner_vld) begin
      bit tok;
      bit full;
      bit taken;
      int epoch;
      tok   = tuner_hdr[MCD_HDR_TOK];
      full  = dut.sched_full[TUNER];
      taken = dut.sched_push[TUNER];
      epoch = int'(tuner_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W]);
      offers++;
      if (taken) accepted_q.push_back(offers);
      if (!taken) begin
        hole_q.push_back(offers);
        holes++;
      end
      if (tok) offered_tok_epoch = epoch;
      // the case sought is a token item that is itself the first offer dropped
      if (tok && !taken) toks_dropped++;
      if (tok && full && !dut.sched_dropping[TUNER] && !tok_dropped) begin
        tok_dropped = 1;
        drop_cycle = cyc;
        dropped_epoch = epoch;
        $display("token item of epoch %0d dropped at a full buffer in cycle %0d, attempt %0d",
                 epoch, cyc, attempts);
      end
    end
  end

  // lane units take a committed set only from an item with tok
  always @(negedge clk) begin
    sched_tag = '0;
    if (rst_n && sched_vld[0] && sched_hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == TUNER) begin
      bit tok;
      int epoch;
      tok   = sched_hdr[MCD_HDR_TOK];
      epoch = int'(sched_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W]);
      if (accepted_q.size() == 0) fail("tuner item out of the scheduler with none accepted");
      sched_tag = MCD_LLR_WORD_W'(accepted_q.pop_front());
      if (!tok && lane_epoch >= 0 && epoch != lane_epoch)
        fail($sformatf(
             {
               "channel %0d enters the lane with an item of epoch %0d without tok (flush %0d, ",
               "restart %0d, offer %0d), the last token in the lane carried epoch %0d, ",
               "the token item of epoch %0d was dropped in cycle %0d"
             },
             TUNER,
             epoch,
             sched_hdr[MCD_HDR_FLUSH],
             sched_hdr[MCD_HDR_RESTART],
             sched_tag,
             lane_epoch,
             dropped_epoch,
             drop_cycle
             ));
      if (tok) begin
        lane_epoch = epoch;
        toks_accepted++;
      end
    end
  end

  // no symbol made after a dropped sample leaves before the restart
  always @(negedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tdest == TUNER) begin
      int index;
      bit restart;
      index   = int'({m_axis_tdata[21:16], m_axis_tdata[13:8], m_axis_tdata[5:0]});
      restart = m_axis_tuser[MCD_TUSER_RESTART];
      beats++;
      if (restart) begin
        while (hole_q.size() > 0 && hole_q[0] < index) void'(hole_q.pop_front());
      end else if (hole_q.size() > 0 && hole_q[0] < index) begin
        fail($sformatf(
             {
               "channel %0d delivers the item of offer %0d without the restart ",
               "mark, after offer %0d was dropped at a full buffer"
             },
             TUNER,
             index,
             hole_q[0]
             ));
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sched_restart_tok";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    case (test_name)
      "sched_restart_tok": commits_on = 1;
      "sched_restart_hole": commits_on = 0;
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (commits_on) begin
      while (!tok_dropped && cyc < MAX_CYCLES) @(negedge clk);
      if (!tok_dropped)
        fail($sformatf("no token item met a full buffer in %0d commits, case not reached", attempts
             ));
      while (cyc < drop_cycle + RESTART_DELAY + TAIL_CYCLES) @(negedge clk);
    end else begin
      while (loads_on && cyc < MAX_CYCLES) @(negedge clk);
      if (loads_on) fail("no overflow met a restart in the lane, case not reached");
      repeat (RESTART_DELAY + LANE_LATENCY + TAIL_CYCLES) @(negedge clk);
    end
    if (restarts == 0) fail("no restart after the overflow");
    $display("%s",
             $sformatf(
                 {"%s: %0d commits, %0d tokens into the lane, %0d dropped, %0d offers dropped, ",
                  "%0d restarts, %0d beats"}, test_name, attempts, toks_accepted, toks_dropped,
                   holes, restarts, beats));
    $display("TEST PASSED");
    $finish;
  end

endmodule
