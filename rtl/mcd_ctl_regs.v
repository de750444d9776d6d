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
    stat_status,
    stat_mer,
    tok_cmt_idx,
    tok_rst_idx,
    stat_drops,
    stat_errs,
    stat_event,
    stat_glb_event,
    stat_ovr_count,
    stat_ic_idx,
    stat_sample_idx,
    adm_lane_load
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
  output wire [MCD_REG_W-1:0] reg_ic_dc;
  output wire [MCD_REG_W-1:0] reg_ic_iq;
  output wire [NUM_CHANNELS-1:0] reg_irq_enable;
  output wire reg_glb_enable;
  output wire [NUM_CHANNELS*MCD_EVENT_W-1:0] reg_event_clr;
  output wire reg_glb_event_clr;
  output wire [NUM_CHANNELS-1:0] reg_drops_clr;
  output wire [NUM_CHANNELS-1:0] reg_errs_clr;
  output wire reg_ovr_clr;

  // read-only contents
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] stat_status;
  input wire [NUM_CHANNELS*MCD_MER_W-1:0] stat_mer;
  input wire [NUM_CHANNELS*MCD_IDX_W-1:0] tok_cmt_idx;
  input wire [NUM_CHANNELS*MCD_IDX_W-1:0] tok_rst_idx;
  input wire [NUM_CHANNELS*MCD_CTL_DROPS_W-1:0] stat_drops;
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] stat_errs;
  input wire [NUM_CHANNELS*MCD_EVENT_W-1:0] stat_event;
  input wire stat_glb_event;
  input wire [MCD_CTL_OVR_W-1:0] stat_ovr_count;
  input wire [MCD_IDX_W-1:0] stat_ic_idx;
  input wire [MCD_IDX_W-1:0] stat_sample_idx;
  input wire [NUM_LANES*MCD_LOAD_W-1:0] adm_lane_load;

  localparam integer N = NUM_CHANNELS;
  localparam integer SW = MCD_CTL_SET_W;
  localparam integer PW = MCD_CTL_PACK_W;
  localparam integer CH_IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer BANK_AW = CH_IDX_W + 1;
  localparam integer BANK_DEPTH = 2 << CH_IDX_W;
  localparam integer WORD_W = MCD_REG_W;
  localparam integer BYTE_W = MCD_REG_W / MCD_APB_STRB_W;
  localparam integer ADDR_LSB = $clog2(MCD_APB_STRB_W);
  localparam integer WIN_W = MCD_APB_AW - MCD_CH_STRIDE_LOG2;
  localparam [WIN_W-1:0] WIN_BASE = MCD_CH_BASE[MCD_APB_AW-1:MCD_CH_STRIDE_LOG2];
  localparam [WIN_W:0] WINDOWS = N[WIN_W:0];
  localparam integer IDX_HI = MCD_CH_STRIDE_LOG2 - 1;
  localparam integer INDEX_W = MCD_CH_STRIDE_LOG2 - ADDR_LSB;
  localparam integer SET_IDX_W = $clog2(MCD_CTL_SET_REGS);
  localparam integer HI_W = MCD_IDX_W - WORD_W;
  localparam [WORD_W-1:0] BUILD_VALUE =
      ({{(WORD_W - MCD_BUILD_CHANNELS_W) {1'b0}}, NUM_CHANNELS[MCD_BUILD_CHANNELS_W-1:0]} <<
       MCD_BUILD_CHANNELS_LSB) |
      ({{(WORD_W - MCD_BUILD_LANES_W) {1'b0}}, NUM_LANES[MCD_BUILD_LANES_W-1:0]} <<
       MCD_BUILD_LANES_LSB);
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
  reg reg_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q <= 1'b0;
    end else begin
      reg_ready_q <= 1'b1;
    end
  end

  // access decode
  wire                  reg_access = psel & penable & reg_ready_q;
  wire                  reg_wr = reg_access & pwrite;
  wire                  reg_rd = reg_access & ~pwrite;
  // byte address, bits 1 and 0 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_APB_AW-1:0] reg_paddr = paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCD_APB_AW-1:0] reg_addr = {reg_paddr[MCD_APB_AW-1:ADDR_LSB], {ADDR_LSB{1'b0}}};
  wire [    WORD_W-1:0] reg_byte_mask;
  wire [    WORD_W-1:0] reg_write_bits = pwdata & reg_byte_mask;

  genvar lane;
  generate
    for (lane = 0; lane < MCD_APB_STRB_W; lane = lane + 1) begin : g_strb
      assign reg_byte_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{pstrb[lane]}};
    end
  endgenerate

  wire                reg_global = (reg_addr < MCD_CH_BASE);
  wire [   WIN_W-1:0] reg_window = reg_addr[MCD_APB_AW-1:MCD_CH_STRIDE_LOG2] - WIN_BASE;
  wire                reg_ch_ok = ~reg_global & ({1'b0, reg_window} < WINDOWS);
  wire [ INDEX_W-1:0] reg_ch_index = reg_addr[IDX_HI:ADDR_LSB];
  wire [MCD_CH_W-1:0] reg_ch = reg_window[MCD_CH_W-1:0];

  reg                 reg_global_mapped;
  always @(*) begin
    case (reg_addr)
      MCD_REG_ID, MCD_REG_BUILD, MCD_REG_COMMIT, MCD_REG_IRQ_STATUS, MCD_REG_IRQ_ENABLE,
      MCD_REG_IC_COMMIT, MCD_REG_IC_DC, MCD_REG_IC_IQ, MCD_REG_GLB_EVENT, MCD_REG_GLB_ENABLE,
      MCD_REG_OVR_COUNT, MCD_REG_IC_IDX_LO, MCD_REG_IC_IDX_HI, MCD_REG_SAMPLE_IDX_LO,
      MCD_REG_SAMPLE_IDX_HI, MCD_REG_LANE0_LOAD:
      reg_global_mapped = 1'b1;
      MCD_REG_LANE1_LOAD: reg_global_mapped = (NUM_LANES > 1);
      default: reg_global_mapped = 1'b0;
    endcase
  end

  wire reg_mapped = reg_global ? reg_global_mapped : reg_ch_ok;
  wire reg_global_wr = reg_wr & reg_global;

  assign pready  = reg_ready_q;
  assign pslverr = reg_access & ~reg_mapped;

  // write strobes
  wire reg_commit_wr = reg_global_wr & (reg_addr == MCD_REG_COMMIT);
  assign reg_commit_mask = reg_commit_wr ? reg_write_bits[N-1:0] : {N{1'b0}};
  assign reg_ic_commit_wr = reg_global_wr & (reg_addr == MCD_REG_IC_COMMIT) & reg_write_bits[0];
  assign reg_glb_event_clr = reg_global_wr & (reg_addr == MCD_REG_GLB_EVENT) & reg_write_bits[0];
  assign reg_ovr_clr = reg_global_wr & (reg_addr == MCD_REG_OVR_COUNT);

  // global read-write registers
  reg [MCD_REG_W-1:0] reg_ic_dc_q;
  reg [MCD_REG_W-1:0] reg_ic_iq_q;
  reg [N-1:0] reg_irq_enable_q;
  reg reg_glb_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ic_dc_q <= MCD_RST_IC_DC;
      reg_ic_iq_q <= MCD_RST_IC_IQ;
      reg_irq_enable_q <= {N{1'b0}};
      reg_glb_enable_q <= 1'b0;
    end else if (reg_global_wr) begin
      if (reg_addr == MCD_REG_IC_DC) begin
        reg_ic_dc_q <= (reg_ic_dc_q & ~reg_byte_mask) | reg_write_bits;
      end
      if (reg_addr == MCD_REG_IC_IQ) begin
        reg_ic_iq_q <= (reg_ic_iq_q & ~reg_byte_mask) | reg_write_bits;
      end
      if (reg_addr == MCD_REG_IRQ_ENABLE) begin
        reg_irq_enable_q <= (reg_irq_enable_q & ~reg_byte_mask[N-1:0]) | reg_write_bits[N-1:0];
      end
      if (reg_addr == MCD_REG_GLB_ENABLE && pstrb[0]) begin
        reg_glb_enable_q <= pwdata[0];
      end
    end
  end

  assign reg_ic_dc = reg_ic_dc_q;
  assign reg_ic_iq = reg_ic_iq_q;
  assign reg_irq_enable = reg_irq_enable_q;
  assign reg_glb_enable = reg_glb_enable_q;

  // sample index high word, latched by a read of the low word
  reg [HI_W-1:0] reg_sample_idx_hi_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_sample_idx_hi_q <= {HI_W{1'b0}};
    end else if (reg_rd && reg_global && reg_addr == MCD_REG_SAMPLE_IDX_LO) begin
      reg_sample_idx_hi_q <= stat_sample_idx[WORD_W+:HI_W];
    end
  end

  // shadow banks
  // every channel has two banks in context RAM. A commit request freezes the
  // current bank for admission, and the first write after it moves the set,
  // merged with the written word, to the other bank.
  reg [N-1:0] reg_bank_cur_q;
  reg [N-1:0] reg_bank_req_q;
  reg [N-1:0] reg_bank_frozen_q;
  reg [BANK_DEPTH-1:0] reg_word_written_q;
  reg reg_rdata_written_q;

  // one read port, register access in the setup phase and in the wait cycle
  // after reset, admission in any other cycle
  wire [CH_IDX_W-1:0] reg_access_ch = reg_ch[CH_IDX_W-1:0];
  wire [CH_IDX_W-1:0] reg_adm_ch = adm_rd_ch[CH_IDX_W-1:0];
  wire reg_access_re = psel & (~penable | ~reg_ready_q);
  wire [BANK_AW-1:0] reg_bank_raddr =
      reg_access_re ? {reg_bank_cur_q[reg_access_ch], reg_access_ch} :
      {reg_bank_req_q[reg_adm_ch], reg_adm_ch};
  wire [PW-1:0] reg_bank_rdata;
  wire [SW-1:0] reg_bank_unpacked;
  wire [SW-1:0] reg_bank_set = reg_rdata_written_q ? reg_bank_unpacked : SHADOW_RESET;

  assign reg_bank_busy = reg_access_re;
  assign reg_req_set   = reg_bank_set;

  reg [WORD_W-1:0] reg_access_word;
  reg [WORD_W-1:0] reg_access_mask;
  always @(*) begin
    case (reg_ch_index[SET_IDX_W-1:0])
      MCD_CTL_S_FREQ[SET_IDX_W-1:0]: reg_access_mask = MCD_CTL_MASK_FREQ;
      MCD_CTL_S_DECIM[SET_IDX_W-1:0]: reg_access_mask = MCD_CTL_MASK_DECIM;
      MCD_CTL_S_MODE[SET_IDX_W-1:0]: reg_access_mask = MCD_CTL_MASK_MODE;
      MCD_CTL_S_LOOP[SET_IDX_W-1:0]: reg_access_mask = MCD_CTL_MASK_LOOP;
      MCD_CTL_S_SYNC[SET_IDX_W-1:0]: reg_access_mask = MCD_CTL_MASK_SYNC;
      MCD_CTL_S_EQ[SET_IDX_W-1:0]: reg_access_mask = MCD_CTL_MASK_EQ;
      default: reg_access_mask = MCD_CTL_MASK_AGC;
    endcase
    case (reg_ch_index[SET_IDX_W-1:0])
      MCD_CTL_S_FREQ[SET_IDX_W-1:0]: reg_access_word = reg_bank_set[MCD_CTL_S_FREQ*WORD_W+:WORD_W];
      MCD_CTL_S_DECIM[SET_IDX_W-1:0]:
      reg_access_word = reg_bank_set[MCD_CTL_S_DECIM*WORD_W+:WORD_W];
      MCD_CTL_S_MODE[SET_IDX_W-1:0]: reg_access_word = reg_bank_set[MCD_CTL_S_MODE*WORD_W+:WORD_W];
      MCD_CTL_S_LOOP[SET_IDX_W-1:0]: reg_access_word = reg_bank_set[MCD_CTL_S_LOOP*WORD_W+:WORD_W];
      MCD_CTL_S_SYNC[SET_IDX_W-1:0]: reg_access_word = reg_bank_set[MCD_CTL_S_SYNC*WORD_W+:WORD_W];
      MCD_CTL_S_EQ[SET_IDX_W-1:0]: reg_access_word = reg_bank_set[MCD_CTL_S_EQ*WORD_W+:WORD_W];
      default: reg_access_word = reg_bank_set[MCD_CTL_S_AGC*WORD_W+:WORD_W];
    endcase
  end

  // write of one word, in place or into the other bank
  wire reg_shadow_wr = reg_wr & reg_ch_ok & (reg_ch_index < MCD_CTL_SET_REGS[INDEX_W-1:0]);
  wire [WORD_W-1:0] reg_shadow_word =
      ((reg_access_word & ~reg_byte_mask) | reg_write_bits) & reg_access_mask;
  wire reg_bank_move = reg_bank_frozen_q[reg_access_ch] &
      (reg_bank_cur_q[reg_access_ch] == reg_bank_req_q[reg_access_ch]);
  wire [BANK_AW-1:0] reg_bank_waddr = {
    reg_bank_cur_q[reg_access_ch] ^ reg_bank_move, reg_access_ch
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SW-1:0] reg_shadow_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PW-1:0] reg_bank_wdata;

  genvar word;
  genvar set_bit;
  generate
    for (word = 0; word < MCD_CTL_SET_REGS; word = word + 1) begin : g_set_word
      assign reg_shadow_set[word*WORD_W+:WORD_W] = (reg_ch_index == word) ? reg_shadow_word :
          reg_bank_set[word*WORD_W+:WORD_W];
    end

    // only the writable bits are kept in the banks
    for (set_bit = 0; set_bit < SW; set_bit = set_bit + 1) begin : g_set_bit
      if (MCD_CTL_SET_MASK[set_bit]) begin : g_kept
        assign reg_bank_wdata[packed_index(set_bit)] = reg_shadow_set[set_bit];
        assign reg_bank_unpacked[set_bit] = reg_bank_rdata[packed_index(set_bit)];
      end else begin : g_reserved
        assign reg_bank_unpacked[set_bit] = 1'b0;
      end
    end
  endgenerate

  mcd_ram_1r1w #(
      .DW(PW),
      .DEPTH(BANK_DEPTH)
  ) u_bank (
      .clk(clk),
      .we(reg_shadow_wr),
      .waddr(reg_bank_waddr),
      .wdata(reg_bank_wdata),
      .re(reg_access_re | adm_rd_vld),
      .raddr(reg_bank_raddr),
      .rdata(reg_bank_rdata)
  );

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_bank_cur_q <= {N{1'b0}};
      reg_bank_req_q <= {N{1'b0}};
      reg_bank_frozen_q <= {N{1'b0}};
      reg_word_written_q <= {BANK_DEPTH{1'b0}};
      reg_rdata_written_q <= 1'b0;
    end else begin
      reg_rdata_written_q <= reg_word_written_q[reg_bank_raddr];
      if (reg_shadow_wr) begin
        reg_word_written_q[reg_bank_waddr] <= 1'b1;
        reg_bank_cur_q[reg_access_ch] <= reg_bank_cur_q[reg_access_ch] ^ reg_bank_move;
      end

      // frozen from the request until admission has read it
      for (c = 0; c < N; c = c + 1) begin
        if (adm_start[c]) begin
          reg_bank_frozen_q[c] <= 1'b1;
          reg_bank_req_q[c] <= reg_bank_cur_q[c];
        end else if (adm_rd_vld && adm_rd_ch == c[MCD_CH_W-1:0]) begin
          reg_bank_frozen_q[c] <= 1'b0;
        end
      end
    end
  end

  // channel windows
  wire [N*WORD_W-1:0] reg_ch_rdata;
  wire [N-1:0] reg_irq_status;
  wire [WORD_W-1:0] reg_irq_status_word;
  wire [WORD_W-1:0] reg_irq_enable_word;

  generate
    if (N < WORD_W) begin : g_word
      assign reg_irq_status_word = {{(WORD_W - N) {1'b0}}, reg_irq_status};
      assign reg_irq_enable_word = {{(WORD_W - N) {1'b0}}, reg_irq_enable_q};
    end else begin : g_full
      assign reg_irq_status_word = reg_irq_status;
      assign reg_irq_enable_word = reg_irq_enable_q;
    end
  endgenerate

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch
      wire reg_ch_wr = reg_wr & reg_ch_ok & (reg_ch == ch);
      reg [WORD_W-1:0] reg_rdata;

      assign reg_event_clr[ch*MCD_EVENT_W+:MCD_EVENT_W] =
          (reg_ch_wr && reg_ch_index == MCD_CH_EVENT[IDX_HI:ADDR_LSB]) ?
          reg_write_bits[MCD_EVENT_W-1:0] : {MCD_EVENT_W{1'b0}};
      assign reg_drops_clr[ch] = reg_ch_wr & (reg_ch_index == MCD_CH_DROPS[IDX_HI:ADDR_LSB]);
      assign reg_errs_clr[ch] = reg_ch_wr & (reg_ch_index == MCD_CH_ERRS[IDX_HI:ADDR_LSB]);
      assign reg_irq_status[ch] = |stat_event[ch*MCD_EVENT_W+:MCD_EVENT_W];
      assign reg_ch_rdata[ch*WORD_W+:WORD_W] = reg_rdata;

      always @(*) begin
        case (reg_ch_index)
          MCD_CH_FREQ[IDX_HI:ADDR_LSB], MCD_CH_DECIM[IDX_HI:ADDR_LSB],
          MCD_CH_MODE[IDX_HI:ADDR_LSB], MCD_CH_LOOP[IDX_HI:ADDR_LSB],
          MCD_CH_SYNC[IDX_HI:ADDR_LSB], MCD_CH_EQ[IDX_HI:ADDR_LSB],
          MCD_CH_AGC[IDX_HI:ADDR_LSB]:
          reg_rdata = reg_access_word;
          MCD_CH_STATUS[IDX_HI:ADDR_LSB]: reg_rdata = stat_status[ch*WORD_W+:WORD_W];
          MCD_CH_MER[IDX_HI:ADDR_LSB]:
          reg_rdata = {{(WORD_W - MCD_MER_W) {1'b0}}, stat_mer[ch*MCD_MER_W+:MCD_MER_W]};
          MCD_CH_CMT_IDX_LO[IDX_HI:ADDR_LSB]: reg_rdata = tok_cmt_idx[ch*MCD_IDX_W+:WORD_W];
          MCD_CH_CMT_IDX_HI[IDX_HI:ADDR_LSB]:
          reg_rdata = {{(WORD_W - HI_W) {1'b0}}, tok_cmt_idx[ch*MCD_IDX_W+WORD_W+:HI_W]};
          MCD_CH_RST_IDX_LO[IDX_HI:ADDR_LSB]: reg_rdata = tok_rst_idx[ch*MCD_IDX_W+:WORD_W];
          MCD_CH_RST_IDX_HI[IDX_HI:ADDR_LSB]:
          reg_rdata = {{(WORD_W - HI_W) {1'b0}}, tok_rst_idx[ch*MCD_IDX_W+WORD_W+:HI_W]};
          MCD_CH_DROPS[IDX_HI:ADDR_LSB]:
          reg_rdata = {
            {(WORD_W - MCD_CTL_DROPS_W) {1'b0}}, stat_drops[ch*MCD_CTL_DROPS_W+:MCD_CTL_DROPS_W]
          };
          MCD_CH_ERRS[IDX_HI:ADDR_LSB]: reg_rdata = stat_errs[ch*WORD_W+:WORD_W];
          default:
          reg_rdata = {{(WORD_W - MCD_EVENT_W) {1'b0}}, stat_event[ch*MCD_EVENT_W+:MCD_EVENT_W]};
        endcase
      end
    end
  endgenerate

  // global read data
  reg [WORD_W-1:0] reg_global_rdata;
  always @(*) begin
    case (reg_addr)
      MCD_REG_ID: reg_global_rdata = MCD_ID_VALUE;
      MCD_REG_BUILD: reg_global_rdata = BUILD_VALUE;
      MCD_REG_IRQ_STATUS: reg_global_rdata = reg_irq_status_word;
      MCD_REG_IRQ_ENABLE: reg_global_rdata = reg_irq_enable_word;
      MCD_REG_IC_DC: reg_global_rdata = reg_ic_dc_q;
      MCD_REG_IC_IQ: reg_global_rdata = reg_ic_iq_q;
      MCD_REG_GLB_EVENT: reg_global_rdata = {{(WORD_W - 1) {1'b0}}, stat_glb_event};
      MCD_REG_GLB_ENABLE: reg_global_rdata = {{(WORD_W - 1) {1'b0}}, reg_glb_enable_q};
      MCD_REG_OVR_COUNT: reg_global_rdata = stat_ovr_count;
      MCD_REG_IC_IDX_LO: reg_global_rdata = stat_ic_idx[0+:WORD_W];
      MCD_REG_IC_IDX_HI: reg_global_rdata = {{(WORD_W - HI_W) {1'b0}}, stat_ic_idx[WORD_W+:HI_W]};
      MCD_REG_SAMPLE_IDX_LO: reg_global_rdata = stat_sample_idx[0+:WORD_W];
      MCD_REG_SAMPLE_IDX_HI: reg_global_rdata = {{(WORD_W - HI_W) {1'b0}}, reg_sample_idx_hi_q};
      MCD_REG_LANE0_LOAD:
      reg_global_rdata = {{(WORD_W - MCD_LOAD_W) {1'b0}}, adm_lane_load[0+:MCD_LOAD_W]};
      MCD_REG_LANE1_LOAD:
      reg_global_rdata = {
        {(WORD_W - MCD_LOAD_W) {1'b0}}, adm_lane_load[(NUM_LANES-1)*MCD_LOAD_W+:MCD_LOAD_W]
      };
      default: reg_global_rdata = {WORD_W{1'b0}};
    endcase
  end

  wire [WORD_W-1:0] reg_rdata_sel = reg_global ? reg_global_rdata :
      reg_ch_rdata[reg_ch*WORD_W+:WORD_W];
  assign prdata = (reg_rd && reg_mapped) ? reg_rdata_sel : {WORD_W{1'b0}};

endmodule
