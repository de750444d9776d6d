module mcd_ctl_regs #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    adm_start,
    reg_bank_busy,
    adm_rd_vld,
    adm_rd_ch,
    reg_req_set,
    reg_commit_mask,
    reg_ic_commit_wr,
    reg_ic_dc,
    reg_ic_iq,
    reg_irq_enable,
    reg_glb_enable,
    reg_event_clr,
    reg_glb_event_clr,
    reg_drops_clr,
    reg_errs_clr,
    reg_ovr_clr,
    rd_status,
    rd_mer,
    rd_cmt_idx,
    rd_rst_idx,
    rd_drops,
    rd_errs,
    rd_event,
    rd_glb_event,
    rd_ovr_count,
    rd_ic_idx,
    rd_sample_idx,
    rd_lane_load
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_ctl_defs.vh"

  input wire clk;
  input wire rst_n;

  // apb4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [MCD_APB_AW-1:0] paddr;
  input wire [MCD_REG_W-1:0] pwdata;
  input wire [MCD_APB_STRB_W-1:0] pstrb;
  output wire [MCD_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // shadow banks
  input wire [NUM_CHANNELS-1:0] adm_start;
  output wire reg_bank_busy;
  input wire adm_rd_vld;
  input wire [MCD_CH_W-1:0] adm_rd_ch;
  output wire [MCD_CTL_SET_W-1:0] reg_req_set;

  // write requests
  output wire [NUM_CHANNELS-1:0] reg_commit_mask;
  output wire reg_ic_commit_wr;
  output reg [MCD_REG_W-1:0] reg_ic_dc;
  output reg [MCD_REG_W-1:0] reg_ic_iq;
  output reg [NUM_CHANNELS-1:0] reg_irq_enable;
  output reg reg_glb_enable;
  output wire [NUM_CHANNELS*MCD_EVENT_W-1:0] reg_event_clr;
  output wire reg_glb_event_clr;
  output wire [NUM_CHANNELS-1:0] reg_drops_clr;
  output wire [NUM_CHANNELS-1:0] reg_errs_clr;
  output wire reg_ovr_clr;

  // read-only contents
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] rd_status;
  input wire [NUM_CHANNELS*MCD_MER_W-1:0] rd_mer;
  input wire [NUM_CHANNELS*MCD_IDX_W-1:0] rd_cmt_idx;
  input wire [NUM_CHANNELS*MCD_IDX_W-1:0] rd_rst_idx;
  input wire [NUM_CHANNELS*MCD_CTL_DROPS_W-1:0] rd_drops;
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] rd_errs;
  input wire [NUM_CHANNELS*MCD_EVENT_W-1:0] rd_event;
  input wire rd_glb_event;
  input wire [MCD_CTL_OVR_W-1:0] rd_ovr_count;
  input wire [MCD_IDX_W-1:0] rd_ic_idx;
  input wire [MCD_IDX_W-1:0] rd_sample_idx;
  input wire [NUM_LANES*MCD_LOAD_W-1:0] rd_lane_load;

  localparam integer N = NUM_CHANNELS;
  localparam integer SW = MCD_CTL_SET_W;
  localparam integer PW = MCD_CTL_PACK_W;
  localparam integer CH_IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer BANK_AW = CH_IDX_W + 1;
  localparam integer BANK_DEPTH = 2 << CH_IDX_W;
  localparam [SW-1:0] SHADOW_RESET = {
    MCD_RST_AGC, MCD_RST_EQ, MCD_RST_SYNC, MCD_RST_LOOP, MCD_RST_MODE, MCD_RST_DECIM, MCD_RST_FREQ
  };

  // position of a writable bit in the packed bank word
  function integer packed_index;
    input integer set_index;
    integer i;
    begin
      packed_index = 0;
      for (i = 0; i < set_index; i = i + 1) begin
        if (MCD_CTL_SET_MASK[i]) begin
          packed_index = packed_index + 1;
        end
      end
    end
  endfunction

  // ready from a register, so the reset net reaches only reset pins
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // access decode
  wire        apb_access = psel & penable & ready_q;
  wire        apb_wr = apb_access & pwrite;
  wire        apb_rd = apb_access & ~pwrite;
  // byte address, bits 1 and 0 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] apb_paddr = paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] apb_addr = {apb_paddr[11:2], 2'b00};
  wire [31:0] apb_bmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] apb_wbits = pwdata & apb_bmask;

  wire        apb_glb = (apb_addr[11:8] == 4'd0);
  wire [ 5:0] apb_win = apb_addr[11:6] - 6'd4;
  wire        apb_ch_ok = ~apb_glb & ({26'd0, apb_win} < N);
  wire [ 3:0] apb_ch_reg = apb_addr[5:2];
  wire [ 4:0] apb_ch = apb_win[4:0];

  reg         glb_mapped;
  always @(*) begin
    case (apb_addr)
      MCD_REG_ID, MCD_REG_BUILD, MCD_REG_COMMIT, MCD_REG_IRQ_STATUS, MCD_REG_IRQ_ENABLE,
      MCD_REG_IC_COMMIT, MCD_REG_IC_DC, MCD_REG_IC_IQ, MCD_REG_GLB_EVENT, MCD_REG_GLB_ENABLE,
      MCD_REG_OVR_COUNT, MCD_REG_IC_IDX_LO, MCD_REG_IC_IDX_HI, MCD_REG_SAMPLE_IDX_LO,
      MCD_REG_SAMPLE_IDX_HI, MCD_REG_LANE0_LOAD:
      glb_mapped = 1'b1;
      MCD_REG_LANE1_LOAD: glb_mapped = (NUM_LANES > 1);
      default: glb_mapped = 1'b0;
    endcase
  end

  wire apb_mapped = apb_glb ? glb_mapped : apb_ch_ok;
  wire glb_wr = apb_wr & apb_glb;

  assign pready  = ready_q;
  assign pslverr = apb_access & ~apb_mapped;

  // write strobes
  wire commit_wr = glb_wr & (apb_addr == MCD_REG_COMMIT);
  assign reg_commit_mask = commit_wr ? apb_wbits[N-1:0] : {N{1'b0}};
  assign reg_ic_commit_wr = glb_wr & (apb_addr == MCD_REG_IC_COMMIT) & apb_wbits[0];
  assign reg_glb_event_clr = glb_wr & (apb_addr == MCD_REG_GLB_EVENT) & apb_wbits[0];
  assign reg_ovr_clr = glb_wr & (apb_addr == MCD_REG_OVR_COUNT);

  // global read-write registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ic_dc <= MCD_RST_IC_DC;
      reg_ic_iq <= MCD_RST_IC_IQ;
      reg_irq_enable <= {N{1'b0}};
      reg_glb_enable <= 1'b0;
    end else if (glb_wr) begin
      if (apb_addr == MCD_REG_IC_DC) begin
        reg_ic_dc <= (reg_ic_dc & ~apb_bmask) | apb_wbits;
      end
      if (apb_addr == MCD_REG_IC_IQ) begin
        reg_ic_iq <= (reg_ic_iq & ~apb_bmask) | apb_wbits;
      end
      if (apb_addr == MCD_REG_IRQ_ENABLE) begin
        reg_irq_enable <= (reg_irq_enable & ~apb_bmask[N-1:0]) | apb_wbits[N-1:0];
      end
      if (apb_addr == MCD_REG_GLB_ENABLE && pstrb[0]) begin
        reg_glb_enable <= pwdata[0];
      end
    end
  end

  // sample index high word, latched by a read of the low word
  reg [15:0] sample_idx_hi_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_idx_hi_q <= 16'd0;
    end else if (apb_rd && apb_glb && apb_addr == MCD_REG_SAMPLE_IDX_LO) begin
      sample_idx_hi_q <= rd_sample_idx[47:32];
    end
  end

  // shadow banks
  // every channel has two banks in context RAM. A commit request freezes the
  // current bank for admission, and the first write after it moves the set,
  // merged with the written word, to the other bank.
  reg [N-1:0] bank_cur_q;
  reg [N-1:0] bank_req_q;
  reg [N-1:0] frozen_q;
  reg [BANK_DEPTH-1:0] written_q;
  reg bank_written_q;

  // one read port, register access in the setup phase and in the wait cycle
  // after reset, admission in any other cycle
  wire [CH_IDX_W-1:0] acc_ch = apb_ch[CH_IDX_W-1:0];
  wire [CH_IDX_W-1:0] adm_ch = adm_rd_ch[CH_IDX_W-1:0];
  wire acc_re = psel & (~penable | ~ready_q);
  wire [BANK_AW-1:0] bank_raddr = acc_re ? {bank_cur_q[acc_ch], acc_ch} :
      {bank_req_q[adm_ch], adm_ch};
  wire [PW-1:0] bank_rdata;
  wire [SW-1:0] bank_unpacked;
  wire [SW-1:0] bank_set = bank_written_q ? bank_unpacked : SHADOW_RESET;

  assign reg_bank_busy = acc_re;
  assign reg_req_set   = bank_set;

  reg [31:0] acc_word;
  reg [31:0] acc_mask;
  always @(*) begin
    case (apb_ch_reg[2:0])
      3'd0: acc_mask = MCD_CTL_MASK_FREQ;
      3'd1: acc_mask = MCD_CTL_MASK_DECIM;
      3'd2: acc_mask = MCD_CTL_MASK_MODE;
      3'd3: acc_mask = MCD_CTL_MASK_LOOP;
      3'd4: acc_mask = MCD_CTL_MASK_SYNC;
      3'd5: acc_mask = MCD_CTL_MASK_EQ;
      default: acc_mask = MCD_CTL_MASK_AGC;
    endcase
    case (apb_ch_reg[2:0])
      3'd0: acc_word = bank_set[MCD_CTL_S_FREQ*32+:32];
      3'd1: acc_word = bank_set[MCD_CTL_S_DECIM*32+:32];
      3'd2: acc_word = bank_set[MCD_CTL_S_MODE*32+:32];
      3'd3: acc_word = bank_set[MCD_CTL_S_LOOP*32+:32];
      3'd4: acc_word = bank_set[MCD_CTL_S_SYNC*32+:32];
      3'd5: acc_word = bank_set[MCD_CTL_S_EQ*32+:32];
      default: acc_word = bank_set[MCD_CTL_S_AGC*32+:32];
    endcase
  end

  // write of one word, in place or into the other bank
  wire shadow_wr = apb_wr & apb_ch_ok & (apb_ch_reg < MCD_CTL_SET_REGS[3:0]);
  wire [31:0] shadow_word = ((acc_word & ~apb_bmask) | apb_wbits) & acc_mask;
  wire bank_move = frozen_q[acc_ch] & (bank_cur_q[acc_ch] == bank_req_q[acc_ch]);
  wire [BANK_AW-1:0] bank_waddr = {bank_cur_q[acc_ch] ^ bank_move, acc_ch};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SW-1:0] shadow_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PW-1:0] bank_wdata;

  genvar word;
  genvar set_bit;
  generate
    for (word = 0; word < MCD_CTL_SET_REGS; word = word + 1) begin : g_set_word
      assign shadow_set[word*32+:32] = (apb_ch_reg == word) ? shadow_word : bank_set[word*32+:32];
    end

    // only the writable bits are kept in the banks
    for (set_bit = 0; set_bit < SW; set_bit = set_bit + 1) begin : g_set_bit
      if (MCD_CTL_SET_MASK[set_bit]) begin : g_kept
        assign bank_wdata[packed_index(set_bit)] = shadow_set[set_bit];
        assign bank_unpacked[set_bit] = bank_rdata[packed_index(set_bit)];
      end else begin : g_reserved
        assign bank_unpacked[set_bit] = 1'b0;
      end
    end
  endgenerate

  mcd_ram_1r1w #(
      .DW(PW),
      .DEPTH(BANK_DEPTH)
  ) u_bank (
      .clk(clk),
      .we(shadow_wr),
      .waddr(bank_waddr),
      .wdata(bank_wdata),
      .re(acc_re | adm_rd_vld),
      .raddr(bank_raddr),
      .rdata(bank_rdata)
  );

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_cur_q <= {N{1'b0}};
      bank_req_q <= {N{1'b0}};
      frozen_q <= {N{1'b0}};
      written_q <= {BANK_DEPTH{1'b0}};
      bank_written_q <= 1'b0;
    end else begin
      bank_written_q <= written_q[bank_raddr];
      if (shadow_wr) begin
        written_q[bank_waddr] <= 1'b1;
        bank_cur_q[acc_ch] <= bank_cur_q[acc_ch] ^ bank_move;
      end

      // frozen from the request until admission has read it
      for (c = 0; c < N; c = c + 1) begin
        if (adm_start[c]) begin
          frozen_q[c]   <= 1'b1;
          bank_req_q[c] <= bank_cur_q[c];
        end else if (adm_rd_vld && adm_rd_ch == c[MCD_CH_W-1:0]) begin
          frozen_q[c] <= 1'b0;
        end
      end
    end
  end

  // channel windows
  wire [N*32-1:0] ch_rdata;
  wire [N-1:0] irq_status;
  wire [31:0] irq_status_word;
  wire [31:0] irq_enable_word;

  generate
    if (N < 32) begin : g_word
      assign irq_status_word = {{(32 - N) {1'b0}}, irq_status};
      assign irq_enable_word = {{(32 - N) {1'b0}}, reg_irq_enable};
    end else begin : g_full
      assign irq_status_word = irq_status;
      assign irq_enable_word = reg_irq_enable;
    end
  endgenerate

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch
      wire ch_wr = apb_wr & apb_ch_ok & (apb_ch == ch);
      reg [31:0] rdata;

      assign reg_event_clr[ch*6+:6] = (ch_wr && apb_ch_reg == MCD_CH_EVENT[5:2]) ?
          apb_wbits[5:0] : 6'd0;
      assign reg_drops_clr[ch] = ch_wr & (apb_ch_reg == MCD_CH_DROPS[5:2]);
      assign reg_errs_clr[ch] = ch_wr & (apb_ch_reg == MCD_CH_ERRS[5:2]);
      assign irq_status[ch] = |rd_event[ch*6+:6];
      assign ch_rdata[ch*32+:32] = rdata;

      always @(*) begin
        case (apb_ch_reg)
          4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd6: rdata = acc_word;
          MCD_CH_STATUS[5:2]: rdata = rd_status[ch*32+:32];
          MCD_CH_MER[5:2]: rdata = {16'd0, rd_mer[ch*16+:16]};
          MCD_CH_CMT_IDX_LO[5:2]: rdata = rd_cmt_idx[ch*48+:32];
          MCD_CH_CMT_IDX_HI[5:2]: rdata = {16'd0, rd_cmt_idx[ch*48+32+:16]};
          MCD_CH_RST_IDX_LO[5:2]: rdata = rd_rst_idx[ch*48+:32];
          MCD_CH_RST_IDX_HI[5:2]: rdata = {16'd0, rd_rst_idx[ch*48+32+:16]};
          MCD_CH_DROPS[5:2]: rdata = {16'd0, rd_drops[ch*16+:16]};
          MCD_CH_ERRS[5:2]: rdata = rd_errs[ch*32+:32];
          default: rdata = {26'd0, rd_event[ch*6+:6]};
        endcase
      end
    end
  endgenerate

  // global read data
  reg [31:0] glb_rdata;
  always @(*) begin
    case (apb_addr)
      MCD_REG_ID: glb_rdata = MCD_ID_VALUE;
      MCD_REG_BUILD: glb_rdata = {22'd0, NUM_LANES[1:0], 2'd0, NUM_CHANNELS[5:0]};
      MCD_REG_IRQ_STATUS: glb_rdata = irq_status_word;
      MCD_REG_IRQ_ENABLE: glb_rdata = irq_enable_word;
      MCD_REG_IC_DC: glb_rdata = reg_ic_dc;
      MCD_REG_IC_IQ: glb_rdata = reg_ic_iq;
      MCD_REG_GLB_EVENT: glb_rdata = {31'd0, rd_glb_event};
      MCD_REG_GLB_ENABLE: glb_rdata = {31'd0, reg_glb_enable};
      MCD_REG_OVR_COUNT: glb_rdata = rd_ovr_count;
      MCD_REG_IC_IDX_LO: glb_rdata = rd_ic_idx[31:0];
      MCD_REG_IC_IDX_HI: glb_rdata = {16'd0, rd_ic_idx[47:32]};
      MCD_REG_SAMPLE_IDX_LO: glb_rdata = rd_sample_idx[31:0];
      MCD_REG_SAMPLE_IDX_HI: glb_rdata = {16'd0, sample_idx_hi_q};
      MCD_REG_LANE0_LOAD: glb_rdata = {16'd0, rd_lane_load[15:0]};
      MCD_REG_LANE1_LOAD: glb_rdata = {16'd0, rd_lane_load[(NUM_LANES-1)*16+:16]};
      default: glb_rdata = 32'd0;
    endcase
  end

  wire [31:0] rdata_sel = apb_glb ? glb_rdata : ch_rdata[apb_ch*32+:32];
  assign prdata = (apb_rd && apb_mapped) ? rdata_sel : 32'd0;

endmodule
