  // register access tests

  function automatic logic [31:0] ch_reset(input int off);
    case (off)
      C_DECIM: return 32'h4000_0108;
      C_MODE: return 32'h1E00_1401;
      C_LOOP: return 32'h0040_8784;
      C_SYNC: return 32'h1ACF_FC1D;
      C_EQ: return 32'h0000_00AA;
      C_AGC: return 32'h0006_2000;
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] ch_mask(input int off);
    case (off)
      C_FREQ, C_SYNC: return 32'hFFFF_FFFF;
      C_DECIM: return 32'hFFFF_F77F;
      C_MODE: return 32'hBF03_3F03;
      C_LOOP: return 32'h00FF_FFFF;
      C_EQ: return 32'h0000_01FF;
      C_AGC: return 32'h000F_FFFF;
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] bmask(input [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic check_reset_values();
    logic [31:0] v;
    logic [31:0] build;
    build = (L << 8) | N;
    expect_rd(R_ID, 32'h4D43_4401, "ID");
    expect_rd(R_BUILD, build, "BUILD");
    expect_rd(R_COMMIT, 0, "COMMIT");
    expect_rd(R_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_rd(R_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_rd(R_IC_COMMIT, 0, "IC_COMMIT");
    expect_rd(R_IC_DC, 0, "IC_DC");
    expect_rd(R_IC_IQ, 32'h0000_4000, "IC_IQ");
    expect_rd(R_GLB_EVENT, 0, "GLB_EVENT");
    expect_rd(R_GLB_ENABLE, 0, "GLB_ENABLE");
    expect_rd(R_OVR_COUNT, 0, "OVR_COUNT");
    expect_rd(R_IC_IDX_LO, 0, "IC_IDX_LO");
    expect_rd(R_IC_IDX_HI, 0, "IC_IDX_HI");
    expect_rd(R_SAMPLE_IDX_HI, 0, "SAMPLE_IDX_HI");
    expect_rd(R_LANE0_LOAD, 0, "LANE0_LOAD");
    if (L > 1) expect_rd(R_LANE1_LOAD, 0, "LANE1_LOAD");
    for (int ch = 0; ch < N; ch++) begin
      for (int off = 0; off < 'h40; off += 4) begin
        expect_rd(ch_addr(ch, off), ch_reset(off), $sformatf("reset value ch %0d", ch));
      end
    end
  endtask

  // one write whose access phase meets a pulse on a bench input
  task automatic write_with_pulse(input [11:0] addr, input [31:0] data, input [3:0] strb,
                                  input int kind, input int ch);
    @(posedge clk);
    #0.1;
    psel = 1; penable = 0; pwrite = 1; paddr = addr; pwdata = data; pstrb = strb;
    @(posedge clk);
    #0.1;
    penable = 1;
    if (kind == 0) out_drop[ch] = 1;
    else if (kind == 1) sched_ovf[ch] = 1;
    else in_ovr = 1;
    @(posedge clk);
    #0.1;
    psel = 0; penable = 0; pwrite = 0; pstrb = 0;
    out_drop = 0; sched_ovf = 0; in_ovr = 0;
  endtask

  task automatic pulse_drop(input int ch, input int kind);
    @(posedge clk);
    #0.1;
    if (kind == 0) out_drop[ch] = 1;
    else sched_ovf[ch] = 1;
    @(posedge clk);
    #0.1;
    out_drop = 0;
    sched_ovf = 0;
  endtask

  task automatic test_regs();
    logic [31:0] v, exp, data;
    logic err;
    longint t;
    int ch;
    logic [31:0] model[int];

    check_reset_values();

    // read-write with strobes
    for (int k = 0; k < 200; k++) begin
      logic [3:0] strb;
      int off;
      ch = $urandom_range(N - 1);
      off = 4 * $urandom_range(6);
      strb = $urandom;
      data = $urandom;
      if (!model.exists(ch * 64 + off)) model[ch*64+off] = ch_reset(off);
      exp = ((model[ch*64+off] & ~bmask(strb)) | (data & bmask(strb))) & ch_mask(off);
      model[ch*64+off] = exp;
      wr(ch_addr(ch, off), data, strb);
      expect_rd(ch_addr(ch, off), exp, "shadow read-write");
    end
    foreach (model[key]) begin
      expect_rd(ch_addr(key / 64, key % 64), model[key], "shadow read-back");
    end

    // global read-write registers
    wr(R_IC_DC, 32'h1234_5678, 4'b0101);
    expect_rd(R_IC_DC, 32'h0034_0078, "IC_DC strobes");
    wr(R_IC_IQ, 32'hAAAA_5555, 4'b1000);
    expect_rd(R_IC_IQ, 32'hAA00_4000, "IC_IQ strobes");
    wr(R_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b0001);
    exp = (N >= 8) ? 32'hFF : ((1 << N) - 1);
    expect_rd(R_IRQ_ENABLE, exp, "IRQ_ENABLE strobes");
    wr(R_IRQ_ENABLE, 32'd0);
    wr(R_GLB_ENABLE, 32'hFFFF_FFFF, 4'b1110);
    expect_rd(R_GLB_ENABLE, 0, "GLB_ENABLE strobe low");
    wr(R_GLB_ENABLE, 32'h1);
    expect_rd(R_GLB_ENABLE, 1, "GLB_ENABLE");
    wr(R_GLB_ENABLE, 32'h0);

    // read-only and write-one registers
    wr(R_ID, 32'd0);
    expect_rd(R_ID, 32'h4D43_4401, "ID after write");
    wr(ch_addr(0, C_STATUS), 32'hFFFF_FFFF);
    expect_rd(ch_addr(0, C_STATUS), 0, "STATUS after write");
    wr(ch_addr(0, C_CMT_LO), 32'hFFFF_FFFF);
    expect_rd(ch_addr(0, C_CMT_LO), 0, "CMT_IDX after write");
    wr(R_LANE0_LOAD, 32'h1);
    expect_rd(R_LANE0_LOAD, 0, "LANE0_LOAD after write");

    // unmapped addresses
    begin
      logic [11:0] bad[$];
      bad = '{12'h02C, 12'h048, 12'h04C, 12'h0FC, 12'h0A0, 12'hFFC, 12'hFC0};
      if (N < 32) begin
        bad.push_back(ch_addr(N, C_FREQ));
        bad.push_back(ch_addr(N, C_STATUS));
      end
      if (L == 1) bad.push_back(R_LANE1_LOAD);
      foreach (bad[i]) begin
        apb_read(bad[i], v, err, t);
        check(err === 1'b1, $sformatf("no pslverr on read of %03h", bad[i]));
        check(v === 0, $sformatf("read of unmapped %03h not zero", bad[i]));
        apb_write(bad[i], 32'hFFFF_FFFF, 4'hF, t, err);
        check(err === 1'b1, $sformatf("no pslverr on write to %03h", bad[i]));
      end
      // writes beyond the build must not alias onto a real channel
      for (int c = 0; c < N; c++) begin
        for (int off = 0; off <= C_AGC; off += 4) begin
          expect_rd(ch_addr(c, off), model.exists(c * 64 + off) ? model[c*64+off] :
                    ch_reset(off), "register changed by an unmapped write");
        end
      end
      check_reset_values_glb();
    end

    // event meets a clearing write: the event wins
    ch = $urandom_range(N - 1);
    pulse_drop(ch, 0);
    idle(2);
    expect_rd(ch_addr(ch, C_EVENT), 32'h4, "EVENT.DROP set");
    expect_rd(ch_addr(ch, C_DROPS), 1, "DROPS counts");
    expect_rd(R_IRQ_STATUS, 1 << ch, "IRQ_STATUS follows EVENT");
    check(irq === 1'b0, "irq without enable");
    wr(R_IRQ_ENABLE, 1 << ch);
    @(negedge clk);
    check(irq === 1'b1, "irq with enable");
    write_with_pulse(ch_addr(ch, C_EVENT), 32'h4, 4'hF, 0, ch);
    idle(2);
    expect_rd(ch_addr(ch, C_EVENT), 32'h4, "W1C lost against a new event");
    wr(ch_addr(ch, C_EVENT), 32'h4, 4'b1110);
    expect_rd(ch_addr(ch, C_EVENT), 32'h4, "W1C with strobe low cleared");
    wr(ch_addr(ch, C_EVENT), 32'h3F);
    expect_rd(ch_addr(ch, C_EVENT), 0, "W1C");
    @(negedge clk);
    check(irq === 1'b0, "irq after clear");

    // counters: clear wins over an increment, any write clears
    expect_rd(ch_addr(ch, C_DROPS), 2, "DROPS two");
    write_with_pulse(ch_addr(ch, C_DROPS), 32'h0, 4'h0, 0, ch);
    idle(2);
    expect_rd(ch_addr(ch, C_DROPS), 0, "DROPS after clear meeting increment");
    wr(ch_addr(ch, C_EVENT), 32'h3F);
    pulse_drop(ch, 1);
    pulse_drop(ch, 1);
    idle(2);
    expect_rd(ch_addr(ch, C_ERRS), 32'h0002_0000, "ERRS overflow count");
    v = 32'h8;
    expect_rd(ch_addr(ch, C_EVENT), v, "EVENT.OVERFLOW");
    wr(ch_addr(ch, C_ERRS), 32'h0, 4'h0);
    expect_rd(ch_addr(ch, C_ERRS), 0, "ERRS after write");
    for (int k = 0; k < 5; k++) begin
      @(posedge clk);
      #0.1;
      in_ovr = 1;
    end
    @(posedge clk);
    #0.1;
    in_ovr = 0;
    expect_rd(R_OVR_COUNT, 5, "OVR_COUNT");
    write_with_pulse(R_OVR_COUNT, 32'h0, 4'h1, 2, 0);
    expect_rd(R_OVR_COUNT, 0, "OVR_COUNT after clear meeting increment");

    // sample index low word, and the latched high word
    begin
      logic [47:0] exp_idx;
      @(posedge clk);
      #0.1;
      psel = 1; penable = 0; pwrite = 0; paddr = R_SAMPLE_IDX_LO;
      @(posedge clk);
      #0.1;
      penable = 1;
      @(negedge clk);
      exp_idx = acc_count - (in_vld ? 1 : 0);
      check(prdata === exp_idx[31:0], $sformatf("SAMPLE_IDX_LO %0d, expected %0d", prdata,
                                                 exp_idx));
      @(posedge clk);
      #0.1;
      psel = 0; penable = 0;
      expect_rd(R_SAMPLE_IDX_HI, {16'd0, exp_idx[47:32]}, "SAMPLE_IDX_HI");
    end
  endtask

  task automatic check_reset_values_glb();
    expect_rd(R_ID, 32'h4D43_4401, "ID");
    expect_rd(R_COMMIT, 0, "COMMIT reads zero");
  endtask

  task automatic test_reset();
    logic [31:0] v;
    logic err;
    longint t;

    // write something, then reset in the middle of an access
    wr(R_IRQ_ENABLE, 32'h1);
    wr(ch_addr(0, C_FREQ), 32'h1234_5678);
    @(posedge clk);
    #0.1;
    psel = 1; penable = 0; pwrite = 1; paddr = ch_addr(0, C_FREQ); pwdata = 32'hCAFE_0000;
    pstrb = 4'hF;
    @(posedge clk);
    #0.1;
    penable = 1;
    #0.5;
    rst_n_raw = 0;
    #0.1;
    check(pready === 1'b0 && prdata === 0 && pslverr === 1'b0 && irq === 1'b0,
          "ports active in reset");
    @(posedge clk);
    #0.1;
    check(pready === 1'b0, "pready in reset");
    psel = 0; penable = 0;
    repeat (3) @(posedge clk);

    // setup phase in the last reset cycle, access in the first cycle after it
    #0.3;
    rst_n_raw = 1;
    @(posedge clk);
    #0.1;
    psel = 1; penable = 0; pwrite = 0; paddr = R_ID;
    @(posedge clk);
    #0.1;
    penable = 1;
    @(negedge clk);
    check(rst_n === 1'b1, "bench reset release timing");
    check(pready === 1'b0, "no wait state in the first cycle after reset");
    check(prdata === 32'd0 && pslverr === 1'b0, "read data before pready");
    @(negedge clk);
    check(pready === 1'b1, "pready low in the second cycle after reset");
    check(prdata === 32'h4D43_4401 && pslverr === 1'b0, "first access after reset");
    @(posedge clk);
    #0.1;
    psel = 0; penable = 0;
    check_reset_values();

    // a write in the first cycle after reset
    #0.3;
    rst_n_raw = 0;
    repeat (2) @(posedge clk);
    #0.3;
    rst_n_raw = 1;
    @(posedge clk);
    #0.1;
    psel = 1; penable = 0; pwrite = 1; paddr = R_IRQ_ENABLE; pwdata = 32'h3; pstrb = 4'hF;
    @(posedge clk);
    #0.1;
    penable = 1;
    @(negedge clk);
    check(pready === 1'b0, "no wait state on a write in the first cycle after reset");
    @(posedge clk);
    @(negedge clk);
    check(pready === 1'b1, "write not completed in the second cycle after reset");
    @(posedge clk);
    #0.1;
    psel = 0; penable = 0; pwrite = 0;
    expect_rd(R_IRQ_ENABLE, 32'h3, "write in the first cycle after reset");

    // reset in the middle of a commit leaves no token behind
    write_set(1, bring_up(0));
    wr(R_COMMIT, 32'h2);
    idle(20);
    do_reset();
    stb_log.delete();
    idle(200);
    check(stb_log.size() == 0, "token after reset");
    expect_rd(ch_addr(1, C_STATUS), 0, "STATUS after reset");
    expect_rd(R_LANE0_LOAD, 0, "load after reset");
  endtask

  task automatic test_ic();
    logic [31:0] v;
    longint t, pulse_cyc, idx;
    logic err;
    gap_pct = 30;
    wr(R_GLB_ENABLE, 1);
    wr(R_IC_DC, 32'h0010_FFF0);
    wr(R_IC_IQ, 32'h0123_3F00);
    fork
      begin
        apb_write(R_IC_COMMIT, 32'h1, 4'hF, t, err);
        wr(R_IC_DC, 32'h7777_7777);
      end
      begin
        pulse_cyc = -1;
        repeat (120) begin
          @(negedge clk);
          if (ctl_ic_commit) begin
            check(pulse_cyc < 0, "ic commit longer than one cycle");
            pulse_cyc = cyc;
          end
        end
      end
    join
    check(pulse_cyc == t + 64, $sformatf("ic commit in cycle %0d, write in %0d", pulse_cyc, t));
    check(ctl_ic_dc_i == 16'hFFF0 && ctl_ic_dc_q == 16'h0010 && ctl_ic_gain == 16'h3F00 &&
          ctl_ic_phase == 16'h0123, "ic set not the one of the commit write");
    idle(10);
    idx = first_idx_from(t + 64);
    expect_rd(R_IC_IDX_LO, idx[31:0], "IC_IDX_LO");
    expect_rd(R_IC_IDX_HI, 0, "IC_IDX_HI");
    expect_rd(R_GLB_EVENT, 1, "GLB_EVENT");
    check(irq === 1'b1, "irq from GLB_EVENT");
    wr(R_GLB_EVENT, 1);
    expect_rd(R_GLB_EVENT, 0, "GLB_EVENT clear");
    check(irq === 1'b0, "irq after GLB_EVENT clear");
  endtask
