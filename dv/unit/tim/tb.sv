`timescale 1ns / 1ps

module tb;

  import "DPI-C" function void tim_model_reset();
  import "DPI-C" function void tim_model_load(
    input int ch,
    input int rolloff
  );
  import "DPI-C" function int tim_model_item(
    input  int hdr,
    input  int xi,
    input  int xq,
    input  int sps,
    input  int loop,
    input  int mod,
    output int out_hdr,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function void tim_gen_init(
    input int  ch,
    input real sps,
    input real ppm,
    input real amp,
    input real rolloff,
    input real t0,
    input int  mod,
    input int  seed
  );
  import "DPI-C" function void tim_gen_next(
    input  int ch,
    output int xi,
    output int xq
  );
  import "DPI-C" function real tim_gen_error(
    input int  ch,
    input real tau
  );
  import "DPI-C" function real tim_model_tau(input int ch);
  import "DPI-C" function real tim_model_step(input int ch);

  `include "mcd_regs.vh"

  localparam int N = `MCD_NUM_CHANNELS;
  localparam int LAT = 6;
  localparam int RST_TIM_CODES = MCD_RST_LOOP & 32'h0000_FF00;
  localparam int RING = 16;
  localparam int HOLD_CYCLES = 8;
  localparam int HOLD_MAX_W = 8;
  localparam int FINE_FROM = 2560;
  localparam int GEAR_SWAP_AT = 3200;
  localparam int MOD_QPSK = 1;
  localparam int MOD_8PSK = 2;

  // token kinds
  localparam int TOK_NONE = 0;
  localparam int TOK_FLUSH = 1;
  localparam int TOK_HITLESS = 2;
  localparam int TOK_RESTART = 3;

  // phase bins of a token item
  localparam int PH_MID_HOST = 0;
  localparam int PH_MID_WAIT = 1;
  localparam int PH_ON_HOST = 2;
  localparam int PH_ON_WAIT = 3;
  localparam int PH_ON_OWED = 4;
  localparam int PH_ON_LANDS = 5;
  localparam int PH_BINS = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chflt_vld;
  logic [12:0] chflt_hdr;
  logic [17:0] chflt_i;
  logic [17:0] chflt_q;
  logic [N*20-1:0] ctl_sps;
  logic [N*32-1:0] ctl_loop;
  logic [N*2-1:0] ctl_mod;
  logic ctl_mf_load_vld;
  logic [4:0] ctl_mf_load_ch;
  logic [5:0] ctl_mf_load_rolloff;
  logic ctl_mf_load_lane;
  logic tim_vld;
  logic [12:0] tim_hdr;
  logic [17:0] tim_i;
  logic [17:0] tim_q;

  mcd_tim #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chflt_vld(chflt_vld),
      .chflt_hdr(chflt_hdr),
      .chflt_i(chflt_i),
      .chflt_q(chflt_q),
      .ctl_sps(ctl_sps),
      .ctl_loop(ctl_loop),
      .ctl_mod(ctl_mod),
      .ctl_mf_load_vld(ctl_mf_load_vld),
      .ctl_mf_load_ch(ctl_mf_load_ch),
      .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
      .ctl_mf_load_lane(ctl_mf_load_lane),
      .tim_vld(tim_vld),
      .tim_hdr(tim_hdr),
      .tim_i(tim_i),
      .tim_q(tim_q)
  );

  always #1 clk = ~clk;

  // test configuration
  string test_name;
  int seed;
  int max_cycles;
  int run_cycles;
  int idle_pct;
  int tok_kind;
  int tok_pct;
  int measure_from;
  real rms_limit;

  // per-channel configuration and state
  int ch_on[N];
  real ch_sps[N];
  real ch_ppm[N];
  real ch_amp[N];
  real ch_rolloff[N];
  int ch_measure[N];
  int ch_sps_reg[N];
  int ch_loop_reg[N];
  int ch_rolloff_reg[N];
  int ch_mod_reg[N];
  int ch_epoch[N];
  int ch_w[N];
  int ch_started[N];
  int ch_tok_req[N];
  int ch_items_since[N];
  int ch_tok_target[N];
  int ch_tok_span[N];
  int ch_tok_count[N];
  int ch_mask[N];
  int grant_ring[N][HOLD_MAX_W];
  int grant_count[N];

  // loop code expected on every on-time strobe
  int gear_pend_narrow[N];
  int gear_narrow[N];
  int gear_loop[N];
  int gear_count[N];
  int gear_exp[RING];
  int gear_vld[RING];
  int fine_before[N];
  int fine_after[N];
  int swapped[N];
  int load_used;

  // independent epoch and token check state
  int chk_out_epoch[N];
  int chk_pend[N];
  int chk_new_epoch[N];
  int chk_last_ontime[N];
  int chk_seen[N];

  // timing measurement
  int meas_sym[N];
  real meas_sum[N];
  real meas_sq[N];
  real meas_max[N];
  int meas_n[N];
  real win_sq[N];
  int win_n[N];
  int lock_sym[N];
  int int_at_bound[N];
  int int_writes[N];

  // expected outputs by cycle
  int exp_vld[RING];
  int exp_hdr[RING];
  int exp_i[RING];
  int exp_q[RING];
  int sent_vld[RING];
  int sent_ch[RING];
  int sent_kind[RING];
  int sent_epoch[RING];

  int phase_hits[PH_BINS];
  int owed_items;
  int owed_lands;
  int min_spacing;
  int reset_at[3];
  int reset_left;
  int resets_done;
  int released;
  int last_strobe[N];
  int cyc;
  int last_ch;
  int errors;
  int outputs;
  int items;
  int tokens;
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  task automatic set_channel(int c, real sps, real ppm, real amp, int measure, int loop, real t0,
                             real rolloff = 0.25, int mod = MOD_QPSK);
    ch_on[c] = 1;
    ch_sps[c] = sps;
    ch_ppm[c] = ppm;
    ch_amp[c] = amp;
    ch_measure[c] = measure;
    ch_sps_reg[c] = int'($floor(sps * 65536.0 + 0.5));
    if (ch_sps_reg[c] < 135301) ch_sps_reg[c] = 135301;
    ch_loop_reg[c] = loop;
    ch_w[c] = (ch_sps_reg[c] * 31 / 32) / 65536;
    ch_tok_span[c] = 2 * int'($ceil(sps)) + 4;
    ch_rolloff[c] = rolloff;
    ch_rolloff_reg[c] = int'($floor(rolloff * 100.0 + 0.5));
    ch_mod_reg[c] = mod;
    tim_gen_init(c, sps, ppm, amp, rolloff, t0, mod, seed * 64 + c);
  endtask

  task automatic configure();
    for (int c = 0; c < N; c++) begin
      ch_on[c] = 0;
      ch_measure[c] = 0;
      ch_epoch[c] = 0;
      ch_started[c] = 0;
      ch_tok_req[c] = TOK_NONE;
      ch_items_since[c] = 0;
      ch_tok_target[c] = 1;
      ch_tok_count[c] = 0;
      ch_mask[c] = 0;
      grant_count[c] = 0;
      chk_seen[c] = 0;
      chk_pend[c] = 0;
      meas_sym[c] = 0;
      meas_sum[c] = 0.0;
      meas_sq[c] = 0.0;
      meas_max[c] = 0.0;
      meas_n[c] = 0;
      win_sq[c] = 0.0;
      win_n[c] = 0;
      lock_sym[c] = -1;
      int_at_bound[c] = 0;
      int_writes[c] = 0;
      gear_pend_narrow[c] = 0;
      gear_count[c] = 0;
      fine_before[c] = 0;
      fine_after[c] = 0;
      swapped[c] = 0;
    end
    idle_pct = 10;
    tok_kind = TOK_NONE;
    tok_pct = 0;
    run_cycles = 200000;
    measure_from = 1500;
    rms_limit = 0.03;

    case (test_name)
      "tim_lock_sps2p1", "tim_lock_sps2p5", "tim_lock_sps4", "tim_lock_sps5": begin
        real sps;
        sps = (test_name == "tim_lock_sps2p1") ? 2.1 : (test_name == "tim_lock_sps2p5") ? 2.5 :
            (test_name == "tim_lock_sps4") ? 4.0 : 5.0;
        set_channel(0, sps, 500.0, 40000.0, 1, RST_TIM_CODES, 0.37 * sps);
        set_channel(1, sps, -500.0, 40000.0, 1, RST_TIM_CODES, 0.81 * sps);
        set_channel(2, 2.1, 0.0, 30000.0, 0, RST_TIM_CODES, 0.5);
        set_channel(3, 3.3, 100.0, 20000.0, 0, RST_TIM_CODES, 1.1);
        idle_pct   = 5;
        run_cycles = int'(4000.0 * sps * 4.0 * 1.15);
      end
      "tim_lock_40msym": begin
        // two 40 Msym/s channels at 5 samples per symbol, each fed every other cycle
        set_channel(0, 5.0, 500.0, 40000.0, 1, RST_TIM_CODES, 1.9);
        set_channel(1, 5.0, -500.0, 40000.0, 1, RST_TIM_CODES, 3.3);
        ch_mask[0] = 8'h55;
        ch_mask[1] = 8'hAA;
        idle_pct   = 0;
        run_cycles = 4000 * 10 + 5000;
      end
      "tim_lock_spsmin": begin
        // the admission limit of 64/31 samples per symbol at the holdoff limit, so
        // on-time strobes can be exactly 8 cycles apart
        set_channel(0, 135301.0 / 65536.0, 500.0, 40000.0, 1, RST_TIM_CODES, 0.7);
        set_channel(1, 135301.0 / 65536.0, -500.0, 40000.0, 1, RST_TIM_CODES, 1.4);
        set_channel(2, 2.5, 200.0, 20000.0, 0, RST_TIM_CODES, 0.1);
        set_channel(3, 4.0, -100.0, 20000.0, 0, RST_TIM_CODES, 0.4);
        ch_mask[0] = 8'h05;
        ch_mask[1] = 8'h0A;
        ch_mask[2] = 8'h50;
        idle_pct   = 0;
        run_cycles = 4000 * 8 + 5000;
      end
      "tim_lock_rolloff": begin
        // both ends of the roll-off range at the lowest and highest rates
        set_channel(0, 2.1, 500.0, 40000.0, 1, RST_TIM_CODES, 0.9, 0.05);
        set_channel(1, 2.1, -500.0, 40000.0, 1, RST_TIM_CODES, 1.6, 0.35);
        set_channel(2, 5.0, -500.0, 40000.0, 1, RST_TIM_CODES, 0.9, 0.05);
        set_channel(3, 5.0, 500.0, 40000.0, 1, RST_TIM_CODES, 1.6, 0.35);
        idle_pct   = 0;
        run_cycles = int'(4000.0 * 5.0 * 4.0 * 1.1);
      end
      "tim_clamp": begin
        // two clocks at the specified limit and two past the integrator bound,
        // which lock with a static timing error, so only their peak is judged
        set_channel(0, 4.0, 500.0, 40000.0, 1, RST_TIM_CODES, 0.6);
        set_channel(1, 4.0, -500.0, 40000.0, 1, RST_TIM_CODES, 1.7);
        set_channel(2, 4.0, 1500.0, 30000.0, 2, RST_TIM_CODES, 0.2);
        set_channel(3, 4.0, -1500.0, 30000.0, 2, RST_TIM_CODES, 2.9);
        ch_mask[0] = 8'h11;
        ch_mask[1] = 8'h22;
        ch_mask[2] = 8'h44;
        ch_mask[3] = 8'h88;
        idle_pct   = 0;
        run_cycles = int'(4000.0 * 4.0 * 4.0 * 1.15);
      end
      "tim_gear": begin
        // 8PSK and QPSK at roll-off 0.05 and 8PSK at 0.20 past the third gear,
        // then a hitless commit on each that swaps its class by modulation or
        // roll-off, and a narrow channel whose tracking code caps at 15
        set_channel(0, 4.0, 200.0, 40000.0, 1, RST_TIM_CODES, 0.6, 0.05, MOD_8PSK);
        set_channel(1, 5.0, -300.0, 30000.0, 0, RST_TIM_CODES, 2.2, 0.05, MOD_QPSK);
        set_channel(2, 2.5, 0.0, 20000.0, 0, (7 << 8) | (14 << 12), 0.3, 0.10, MOD_8PSK);
        set_channel(3, 4.0, -200.0, 40000.0, 1, RST_TIM_CODES, 1.7, 0.20, MOD_8PSK);
        ch_mask[0] = 8'h11;
        ch_mask[1] = 8'h22;
        ch_mask[2] = 8'h44;
        ch_mask[3] = 8'h88;
        idle_pct   = 0;
        run_cycles = 5500 * 16;
      end
      "tim_power": begin
        set_channel(0, 4.0, 500.0, 40000.0, 1, RST_TIM_CODES, 1.3);
        set_channel(1, 4.0, 500.0, 40000.0 / 19.95, 1, RST_TIM_CODES, 1.3);
        set_channel(2, 2.5, -300.0, 10000.0, 0, RST_TIM_CODES, 0.2);
        // identical symbols on both measured channels
        tim_gen_init(1, 4.0, 500.0, 40000.0 / 19.95, 0.25, 1.3, MOD_QPSK, seed * 64);
        idle_pct   = 5;
        run_cycles = 4000 * 4 * 3 + 5000;
      end
      "tim_flush_phases", "tim_hitless_phases": begin
        set_channel(0, 2.1, 500.0, 40000.0, 0, RST_TIM_CODES, 0.3);
        set_channel(1, 2.5, -500.0, 30000.0, 0, RST_TIM_CODES, 0.9);
        set_channel(2, 4.0, 200.0, 20000.0, 0, RST_TIM_CODES, 1.7);
        set_channel(3, 5.0, 0.0, 10000.0, 0, RST_TIM_CODES, 2.2);
        tok_kind   = (test_name == "tim_flush_phases") ? TOK_FLUSH : TOK_HITLESS;
        // dense fixed patterns at the holdoff limit make owed steps common
        ch_mask[2] = 8'h15;
        ch_mask[3] = 8'hAA;
        idle_pct   = 0;
        run_cycles = 200000;
      end
      "tim_random", "tim_reset": begin
        for (int c = 0; c < N; c++) begin
          real sps;
          sps = 135301.0 / 65536.0 + (5.0 - 135301.0 / 65536.0) * real'(rnd() % 1000) / 999.0;
          set_channel(c, sps, real'(rnd_range(-500, 500)), real'(rnd_range(2000, 60000)), 0,
                      (rnd_range(4, 9) << 8) | (rnd_range(6, 11) << 12), real'(rnd() % 100) / 20.0);
          ch_mod_reg[c] = rnd_range(0, 2);
        end
        tok_kind = -1;
        tok_pct = 2;
        idle_pct = 20;
        run_cycles = (test_name == "tim_reset") ? 300000 : 1000000;
        if (test_name == "tim_reset") begin
          reset_at[0] = rnd_range(20000, 90000);
          reset_at[1] = rnd_range(110000, 190000);
          reset_at[2] = rnd_range(210000, 290000);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    max_cycles = run_cycles + 1000;
  endtask

  // a channel may be granted when it was not granted last cycle and its
  // w-th most recent grant is at least 8 cycles old
  function automatic int eligible(int c);
    if (!ch_on[c]) return 0;
    if (c == last_ch) return 0;
    if (!ch_started[c] && load_used) return 0;
    if (grant_count[c] >= ch_w[c]) begin
      if (cyc - grant_ring[c][(grant_count[c]-ch_w[c])%HOLD_MAX_W] < HOLD_CYCLES) return 0;
    end
    return 1;
  endfunction

  function automatic int phase_bin();
    if (!dut.tim_next_on_s1) return dut.tim_in_unit_s1 ? PH_MID_HOST : PH_MID_WAIT;
    if (dut.tim_hold_s1) return PH_ON_OWED;
    if (dut.tim_apply_s1) return PH_ON_LANDS;
    return dut.tim_in_unit_s1 ? PH_ON_HOST : PH_ON_WAIT;
  endfunction

  // one bank load per cycle, as mcd_ctl issues them
  task automatic drive_load(int c);
    ctl_mf_load_vld = 1'b1;
    ctl_mf_load_ch = c[4:0];
    ctl_mf_load_rolloff = ch_rolloff_reg[c][5:0];
    ctl_mf_load_lane = 1'b0;
    tim_model_load(c, ch_rolloff_reg[c]);
    gear_pend_narrow[c] = ch_rolloff_reg[c] < 20;
    load_used = 1;
  endtask

  task automatic request_tokens(int c);
    int kind;
    if (ch_tok_req[c] != TOK_NONE || !ch_started[c] || load_used) return;
    if (test_name == "tim_gear") begin
      if (!swapped[c] && gear_count[c] >= GEAR_SWAP_AT) begin
        ch_tok_req[c] = TOK_HITLESS;
        case (c)
          0: ch_mod_reg[c] = MOD_QPSK;
          1: ch_mod_reg[c] = MOD_8PSK;
          2: ch_rolloff_reg[c] = 35;
          default: ch_rolloff_reg[c] = 5;
        endcase
        swapped[c] = 1;
      end
    end else if (tok_kind == TOK_FLUSH || tok_kind == TOK_HITLESS) begin
      // hitless commits are at least a symbol apart, as the busy rule keeps them,
      // and every other flush waits until the loop has left its settling phase
      if (ch_items_since[c] + 1 >= ch_tok_target[c] + 3 +
          (tok_kind == TOK_HITLESS ? ch_tok_span[c] : 0) +
          (tok_kind == TOK_FLUSH && ch_tok_count[c] % 2 ? 12 * ch_tok_span[c] : 0)) begin
        ch_tok_req[c] = tok_kind;
        ch_tok_target[c] = (ch_tok_target[c] % ch_tok_span[c]) + 1;
      end
    end else if (tok_kind < 0 && c >= 2 && ch_items_since[c] > 4 && rnd_range(
            0, 999
        ) < tok_pct) begin
      kind = rnd_range(1, 3);
      ch_tok_req[c] = kind;
    end
    if (ch_tok_req[c] == TOK_FLUSH || ch_tok_req[c] == TOK_HITLESS) begin
      // the committed set changes ahead of the token, as mcd_ctl drives it
      ch_epoch[c] = (ch_epoch[c] + 1) % 16;
      if (ch_tok_req[c] == TOK_FLUSH && tok_kind < 0) begin
        ch_loop_reg[c] = (rnd_range(4, 9) << 8) | (rnd_range(6, 11) << 12);
        if (rnd_range(0, 1)) ch_sps_reg[c] = rnd_range(135301, 327680);
      end
      if (tok_kind < 0) begin
        ch_rolloff_reg[c] = rnd_range(5, 35);
        ch_mod_reg[c] = rnd_range(0, 2);
      end
      ctl_sps[c*20+:20] = ch_sps_reg[c][19:0];
      ctl_loop[c*32+:32] = ch_loop_reg[c];
      ctl_mod[c*2+:2] = ch_mod_reg[c][1:0];
      drive_load(c);
    end
  endtask

  task automatic send_item(int c, int slot);
    int xi, xq, hdr, ohdr, oi, oq, emit, kind;
    kind = ch_started[c] ? ch_tok_req[c] : TOK_FLUSH;
    if (!ch_started[c]) begin
      ch_epoch[c] = 1;
      ctl_sps[c*20+:20] = ch_sps_reg[c][19:0];
      ctl_loop[c*32+:32] = ch_loop_reg[c];
      ctl_mod[c*2+:2] = ch_mod_reg[c][1:0];
      drive_load(c);
    end
    ch_started[c] = 1;
    tim_gen_next(c, xi, xq);
    hdr = (c << 8) | (ch_epoch[c] << 4);
    case (kind)
      TOK_FLUSH: hdr |= 3;
      TOK_HITLESS: hdr |= 1;
      TOK_RESTART: hdr |= 6;
      default: ;
    endcase
    chflt_vld = 1'b1;
    chflt_hdr = hdr[12:0];
    chflt_i = xi[17:0];
    chflt_q = xq[17:0];
    emit = tim_model_item(hdr, xi, xq, ch_sps_reg[c], ch_loop_reg[c], ch_mod_reg[c], ohdr, oi, oq);
    exp_vld[slot] = emit;
    exp_hdr[slot] = ohdr;
    exp_i[slot] = oi & 18'h3ffff;
    exp_q[slot] = oq & 18'h3ffff;
    sent_vld[slot] = 1;
    sent_ch[slot] = c;
    sent_kind[slot] = kind;
    sent_epoch[slot] = ch_epoch[c];
    if (kind != TOK_NONE) begin
      ch_items_since[c] = 0;
      ch_tok_count[c]++;
      ch_w[c] = (ch_sps_reg[c] * 31 / 32) / 65536;
      tokens++;
    end else begin
      ch_items_since[c]++;
    end
    ch_tok_req[c] = TOK_NONE;
    grant_ring[c][grant_count[c]%HOLD_MAX_W] = cyc;
    grant_count[c]++;
    items++;
    expect_gear(c, kind, emit && ((ohdr >> 3) & 1));
    if (emit && ((ohdr >> 3) & 1) && ch_measure[c]) measure(c);
  endtask

  // code of the on-time strobe hosted by an item, from the rules of the unit
  // section, due at the loop's cycle 3
  task automatic expect_gear(int c, int kind, int ontime);
    int acq, trk, code;
    if (kind == TOK_FLUSH || kind == TOK_HITLESS) begin
      gear_narrow[c] = gear_pend_narrow[c] && ch_mod_reg[c] == MOD_8PSK;
      gear_loop[c]   = ch_loop_reg[c];
    end
    if (kind == TOK_FLUSH || kind == TOK_RESTART) gear_count[c] = 0;
    if (!ontime) return;
    acq  = (gear_loop[c] >> 8) & 15;
    trk  = (gear_loop[c] >> 12) & 15;
    code = (gear_count[c] < 512) ? acq : trk;
    if (gear_narrow[c] && gear_count[c] >= FINE_FROM) begin
      code = (trk + 2 > 15) ? 15 : trk + 2;
      if (swapped[c]) fine_after[c]++;
      else fine_before[c]++;
    end
    gear_exp[(cyc+3)%RING] = code;
    gear_vld[(cyc+3)%RING] = 1;
    gear_count[c]++;
  endtask

  task automatic check_gear(int slot);
    if (dut.u_loop.tim_ontime_s3 !== gear_vld[slot][0])
      fail($sformatf(
           "cycle %0d: on-time strobe in loop cycle 3 %b, expected %0d",
           cyc,
           dut.u_loop.tim_ontime_s3,
           gear_vld[slot]
           ));
    if (gear_vld[slot] && dut.u_loop.tim_gear_s3 !== gear_exp[slot][3:0])
      fail($sformatf(
           "cycle %0d: loop code %0d, expected %0d", cyc, dut.u_loop.tim_gear_s3, gear_exp[slot]));
  endtask

  task automatic measure(int c);
    real e;
    e = tim_gen_error(c, tim_model_tau(c));
    meas_sym[c]++;
    win_sq[c] += e * e;
    win_n[c]++;
    if (win_n[c] == 250) begin
      if (lock_sym[c] < 0 && $sqrt(win_sq[c] / 250.0) < rms_limit) lock_sym[c] = meas_sym[c];
      win_sq[c] = 0.0;
      win_n[c]  = 0;
    end
    if (meas_sym[c] >= measure_from) begin
      meas_sum[c] += e;
      meas_sq[c] += e * e;
      meas_n[c]++;
      if ((e < 0 ? -e : e) > meas_max[c]) meas_max[c] = (e < 0 ? -e : e);
    end
  endtask

  // the acquisition transient may reach the bound, so a measured channel
  // counts its writes only from the start of the residual
  task automatic check_integrator(int c, longint offset);
    longint reach;
    reach = (longint'(ch_sps_reg[c]) << 2) + (longint'(ch_sps_reg[c]) << 1);
    if (offset < -reach || offset > reach)
      fail($sformatf("channel %0d integrator %0d from nominal, bound %0d", c, offset, reach));
    if (!ch_measure[c] || meas_sym[c] >= measure_from) begin
      int_writes[c]++;
      if (offset == -reach || offset == reach) int_at_bound[c]++;
    end
  endtask

  // rules of the unit section applied to the outputs, apart from the model
  task automatic check_tokens(int slot);
    int c, kind, ep, o_tok, o_flush, o_restart, o_ontime, o_epoch;
    if (!sent_vld[slot]) begin
      if (tim_vld)
        fail($sformatf("output in cycle %0d without an input %0d cycles before", cyc, LAT));
      return;
    end
    c = sent_ch[slot];
    kind = sent_kind[slot];
    ep = sent_epoch[slot];
    if (kind == TOK_HITLESS) begin
      chk_pend[c] = 1;
      chk_new_epoch[c] = ep;
    end
    if ((kind == TOK_FLUSH || kind == TOK_RESTART) && !tim_vld)
      fail($sformatf("flushing item of channel %0d produced no output", c));
    if (!tim_vld) return;
    o_tok = tim_hdr[0];
    o_flush = tim_hdr[1];
    o_restart = tim_hdr[2];
    o_ontime = tim_hdr[3];
    o_epoch = tim_hdr[7:4];
    if (tim_hdr[12:8] != c) fail($sformatf("output channel %0d, expected %0d", tim_hdr[12:8], c));
    if (kind == TOK_FLUSH || kind == TOK_RESTART) begin
      if (!o_flush || !o_ontime || o_epoch != ep || o_restart != (kind == TOK_RESTART) ||
          o_tok != (kind == TOK_FLUSH || chk_pend[c]))
        fail($sformatf("channel %0d flush output hdr %h, epoch %0d", c, tim_hdr, ep));
      chk_out_epoch[c] = ep;
      chk_pend[c] = 0;
      chk_seen[c] = 1;
    end else begin
      if (o_flush || o_restart) fail($sformatf("channel %0d flush flag without a flush", c));
      if (chk_seen[c] && o_ontime == chk_last_ontime[c])
        fail($sformatf("channel %0d outputs do not alternate", c));
      if (o_ontime && chk_pend[c]) begin
        if (!o_tok || o_epoch != chk_new_epoch[c])
          fail($sformatf("channel %0d hitless token not on first on-time output", c));
        chk_out_epoch[c] = chk_new_epoch[c];
        chk_pend[c] = 0;
      end else if (o_tok || o_epoch != chk_out_epoch[c]) begin
        fail($sformatf(
             "channel %0d output epoch %0d tok %0d, expected epoch %0d",
             c,
             o_epoch,
             o_tok,
             chk_out_epoch[c]
             ));
      end
    end
    chk_last_ontime[c] = o_ontime;
  endtask

  task automatic check_output(int slot);
    if (tim_vld !== exp_vld[slot][0]) begin
      fail($sformatf("cycle %0d: tim_vld %b, model %0d", cyc, tim_vld, exp_vld[slot]));
    end
    if (tim_vld) begin
      outputs++;
      if (tim_hdr !== exp_hdr[slot][12:0] || tim_i !== exp_i[slot][17:0] ||
          tim_q !== exp_q[slot][17:0]) begin
        fail($sformatf(
             "cycle %0d: output hdr %h i %0d q %0d, model hdr %h i %0d q %0d",
             cyc,
             tim_hdr,
             $signed(
                 tim_i
             ),
             $signed(
                 tim_q
             ),
             exp_hdr[slot][12:0],
             $signed(
                 exp_i[slot][17:0]
             ),
             $signed(
                 exp_q[slot][17:0]
             )
             ));
      end
    end
  endtask

  task automatic report();
    int nphase;
    string why;
    why = "";
    for (int c = 0; c < N; c++) begin
      real mean, rms;
      if (!ch_measure[c]) continue;
      if (meas_n[c] < 1000) fail($sformatf("channel %0d measured only %0d symbols", c, meas_n[c]));
      mean = meas_sum[c] / meas_n[c];
      rms  = $sqrt(meas_sq[c] / meas_n[c]);
      $display("channel %0d sps %0.3f ppm %0.0f amp %0.0f roll-off %0.2f: lock by symbol %0d", c,
               ch_sps[c], ch_ppm[c], ch_amp[c], ch_rolloff[c], lock_sym[c]);
      $display("  residual mean %0.4f rms %0.4f max %0.4f symbols, step %0.7f", mean, rms,
               meas_max[c], tim_model_step(c));
      if ((lock_sym[c] < 0 || lock_sym[c] > 1500) && why == "")
        why = $sformatf("channel %0d not locked within 1500 symbols", c);
      if ((ch_measure[c] == 1 && (rms > rms_limit || (mean < 0 ? -mean : mean) > 0.01)) ||
          meas_max[c] > 0.1)
        if (why == "") why = $sformatf("channel %0d residual timing error too large", c);
    end
    if (why != "") fail(why);
    if (test_name == "tim_power") begin
      real r0, r1, s0, s1;
      r0 = $sqrt(meas_sq[0] / meas_n[0]);
      r1 = $sqrt(meas_sq[1] / meas_n[1]);
      s0 = tim_model_step(0);
      s1 = tim_model_step(1);
      if ((r0 > r1 ? r0 - r1 : r1 - r0) > 0.005)
        fail($sformatf("residual differs with power: %0.4f and %0.4f", r0, r1));
      if ((s0 > s1 ? s0 - s1 : s1 - s0) > 2.0e-4)
        fail($sformatf("loop step differs with power: %0.7f and %0.7f", s0, s1));
      if ((lock_sym[0] > lock_sym[1] ? lock_sym[0] - lock_sym[1] : lock_sym[1] - lock_sym[0]) > 250)
        fail("lock time differs with power");
    end
    if (test_name == "tim_gear") begin
      for (int c = 0; c < 4; c++)
      $display(
          "channel %0d: %0d strobes at the third gear before the hitless commit, %0d after",
          c,
          fine_before[c],
          fine_after[c]
      );
      if (!swapped[0] || !swapped[1] || !swapped[2] || !swapped[3])
        fail("hitless commit not placed");
      if (fine_before[0] < 500 || fine_after[1] < 500 || fine_before[2] < 500 || fine_after[3] < 500)
        fail("too few strobes at the third gear");
      if (fine_after[0] != 0 || fine_before[1] != 0 || fine_after[2] != 0 || fine_before[3] != 0)
        fail("third gear outside 8PSK below roll-off 0.20");
    end
    if (test_name == "tim_clamp") begin
      for (int c = 0; c < 4; c++) begin
        $display("channel %0d: %0d of %0d integrator writes at the bound", c, int_at_bound[c],
                 int_writes[c]);
      end
      if (int_at_bound[0] != 0 || int_at_bound[1] != 0)
        fail("integrator at its bound for a clock within the tolerance");
      if (int_at_bound[2] < 100 || int_at_bound[3] < 100)
        fail("integrator bound not reached for a clock past it");
    end
    if (tok_kind == TOK_FLUSH || tok_kind == TOK_HITLESS) begin
      nphase = 0;
      for (int b = 0; b < PH_BINS; b++) begin
        $display("token phase %0d: %0d tokens", b, phase_hits[b]);
        if (phase_hits[b] > 0) nphase++;
      end
      if (nphase != PH_BINS) fail("a strobe phase was never hit by a token");
    end
    $display("%0d cycles, %0d items, %0d outputs, %0d tokens", cyc, items, outputs, tokens);
    $display(
        "%0d items met an owed step, %0d owed steps landed, on-time strobes %0d cycles apart at least",
        owed_items, owed_lands, min_spacing);
    if (owed_lands == 0) fail("no mid strobe was emitted before its step landed");
    if (test_name == "tim_reset" && resets_done != 3) fail("resets not applied");
    if ((test_name == "tim_lock_40msym" || test_name == "tim_random") && owed_items == 0)
      fail("no item arrived while a step was owed");
    if (test_name == "tim_lock_spsmin" && min_spacing != 8)
      fail("on-time strobes never came at the 8-cycle limit");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tim_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545F4914F6CDD1D ^ longint'(seed);
    tim_model_reset();
    ctl_sps = '0;
    ctl_loop = '0;
    ctl_mod = '0;
    ctl_mf_load_vld = 1'b0;
    ctl_mf_load_ch = '0;
    ctl_mf_load_rolloff = '0;
    ctl_mf_load_lane = 1'b0;
    load_used = 0;
    chflt_vld = 1'b0;
    chflt_hdr = '0;
    chflt_i = '0;
    chflt_q = '0;
    for (int s = 0; s < RING; s++) begin
      exp_vld[s]  = 0;
      sent_vld[s] = 0;
      gear_vld[s] = 0;
    end
    for (int b = 0; b < PH_BINS; b++) phase_hits[b] = 0;
    owed_items = 0;
    owed_lands = 0;
    min_spacing = 1 << 30;
    resets_done = 0;
    released = 0;
    for (int r = 0; r < 3; r++) reset_at[r] = -1;
    configure();
    cyc = 0;
    last_ch = -1;
    errors = 0;
    outputs = 0;
    items = 0;
    tokens = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cyc++;
      ctl_mf_load_vld = 1'b0;
      load_used = 0;

      // reset in mid-traffic, after which every channel restarts with a flush
      // because the context memories keep their contents
      if (resets_done < 3 && cyc == reset_at[resets_done]) begin
        // the item of the last cycle stays on the input through the first
        // reset cycle, where mcd_tim must not take it
        rst_n = 1'b0;
        #0.1;
        reset_left = rnd_range(1, 4);
        resets_done++;
        tim_model_reset();
        for (int s = 0; s < RING; s++) begin
          exp_vld[s]  = 0;
          sent_vld[s] = 0;
          gear_vld[s] = 0;
        end
        for (int c = 0; c < N; c++) begin
          ch_started[c] = 0;
          gear_pend_narrow[c] = 0;
          ch_tok_req[c] = TOK_NONE;
          chk_seen[c] = 0;
          chk_pend[c] = 0;
          grant_count[c] = 0;
        end
        last_ch = -1;
        if (tim_vld) fail("tim_vld high in reset");
        continue;
      end
      if (!rst_n) begin
        chflt_vld = 1'b0;
        if (tim_vld) fail("tim_vld high in reset");
        reset_left--;
        // an item goes in on the first edge after the release
        if (reset_left == 0) begin
          rst_n = 1'b1;
          released = 1;
        end else begin
          continue;
        end
      end

      // outputs of this cycle
      check_output(cyc % RING);
      check_tokens(cyc % RING);
      check_gear(cyc % RING);
      exp_vld[cyc%RING]  = 0;
      sent_vld[cyc%RING] = 0;
      gear_vld[cyc%RING] = 0;

      // phase of a token item now in cycle 1, and items that meet an owed step
      if (dut.tim_vld_s1 && dut.tim_hdr_s1[0]) phase_hits[phase_bin()]++;
      if (dut.tim_vld_s1 && !dut.tim_flush_s1 && dut.tim_hold_s1) owed_items++;
      if (dut.tim_vld_s1 && !dut.tim_flush_s1 && dut.tim_apply_s1) owed_lands++;
      if (tok_kind >= 0 && dut.u_loop.tim_ontime_s8)
        check_integrator(int'(dut.u_loop.tim_ch_s8), longint'(dut.u_loop.tim_off_new_s8));
      if (dut.tim_emit_s1 && dut.tim_ontime_s1) begin
        int c;
        c = dut.tim_hdr_s1[12:8];
        if (!dut.tim_flush_s1 && cyc - last_strobe[c] < min_spacing)
          min_spacing = cyc - last_strobe[c];
        last_strobe[c] = cyc;
      end

      // commits, placed on the next item of the channel
      for (int c = 0; c < N; c++) request_tokens(c);

      // next item
      chflt_vld = 1'b0;
      if (cyc < run_cycles && (released || rnd_range(0, 99) >= idle_pct)) begin
        int pick, count;
        released = 0;
        pick = -1;
        count = 0;
        for (int c = 0; c < N; c++) begin
          if (ch_mask[c][cyc%8]) begin
            if (!eligible(c)) fail($sformatf("fixed pattern of channel %0d breaks the holdoff", c));
            pick = c;
          end
        end
        for (int c = 0; c < N && pick < 0; c++) begin
          if (eligible(c) && ch_mask[c] == 0) begin
            count++;
            if (rnd_range(1, count) == 1) pick = c;
          end
        end
        if (pick >= 0) begin
          send_item(pick, (cyc + LAT) % RING);
        end
        last_ch = pick;
      end else begin
        last_ch = -1;
      end

      if (cyc >= run_cycles + 2 * RING) begin
        report();
        $display("TEST PASSED");
        $finish;
      end
      if (cyc > max_cycles) fail("watchdog");
    end
  end

endmodule
