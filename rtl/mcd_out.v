module mcd_out #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    demap_vld,
    demap_hdr,
    demap_llr,
    demap_lock,
    demap_slip,
    ctl_out_drop,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tdest,
    m_axis_tuser,
    out_drop,
    out_half
);

  `include "mcd_defs.vh"
  `include "mcd_out_defs.vh"

  input wire clk;
  input wire rst_n;

  // demapper items
  input wire [NUM_LANES-1:0] demap_vld;
  input wire [NUM_LANES*MCD_HDR_W-1:0] demap_hdr;
  input wire [NUM_LANES*MCD_LLR_WORD_W-1:0] demap_llr;
  input wire [NUM_LANES-1:0] demap_lock;
  input wire [NUM_LANES-1:0] demap_slip;
  input wire [NUM_CHANNELS-1:0] ctl_out_drop;

  // output stream
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [MCD_TDATA_W-1:0] m_axis_tdata;
  output wire [MCD_CH_W-1:0] m_axis_tdest;
  output wire [MCD_TUSER_W-1:0] m_axis_tuser;

  // flow control
  output wire [NUM_CHANNELS-1:0] out_drop;
  output wire [NUM_CHANNELS-1:0] out_half;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam integer EW = MCD_OUT_ENTRY_W;
  localparam integer PW = MCD_OUT_PTR_W;
  localparam [PW-1:0] FULL_COUNT = MCD_OUT_DEPTH[PW-1:0];
  localparam [PW-1:0] HALF_COUNT = MCD_OUT_HALF[PW-1:0];
  localparam [MCD_OUT_QPTR_W:0] QUEUE_SIZE = MCD_OUT_QUEUE[MCD_OUT_QPTR_W:0];
  localparam [MCD_OUT_QPTR_W-1:0] QUEUE_LAST = QUEUE_SIZE[MCD_OUT_QPTR_W-1:0] - 1'b1;
  localparam integer CH_AW = (N > 1) ? $clog2(N) : 1;
  localparam integer RAM_AW = CH_AW + MCD_OUT_AW;
  localparam integer LANE_W = (L > 1) ? $clog2(L) : 1;
  localparam integer BEAT_LLRS = MCD_LLR_WORD_W / MCD_LLR_W;
  localparam integer LLR_SLOT_W = MCD_TDATA_W / BEAT_LLRS;

  function [MCD_CH_W-1:0] lowest_index;
    input [N-1:0] mask;
    integer i;
    begin
      lowest_index = {MCD_CH_W{1'b0}};
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_index = i[MCD_CH_W-1:0];
        end
      end
    end
  endfunction

  // output queue and reads in flight
  reg [MCD_CH_W+EW-1:0] out_queue_q[0:MCD_OUT_QUEUE-1];
  reg [MCD_OUT_QPTR_W-1:0] out_queue_head_q;
  reg [MCD_OUT_QPTR_W-1:0] out_queue_tail_q;
  reg [MCD_OUT_QPTR_W-1:0] out_queue_count_q;
  reg out_rd_vld_q;
  reg [MCD_CH_W-1:0] out_rd_ch_q;
  wire [EW-1:0] out_rd_data;

  // round robin over non-empty fifos
  wire [N-1:0] out_nonempty;
  reg [MCD_CH_W-1:0] out_last_q;
  wire [N-1:0] out_after_last = ~(({{(N - 1) {1'b0}}, 1'b1} << out_last_q) |
      (({{(N - 1) {1'b0}}, 1'b1} << out_last_q) - 1'b1));
  wire [N-1:0] out_upper = out_nonempty & out_after_last;
  wire out_grant_vld = (|out_nonempty) &&
      ({1'b0, out_queue_count_q} + {{MCD_OUT_QPTR_W{1'b0}}, out_rd_vld_q} < QUEUE_SIZE);
  wire [MCD_CH_W-1:0] out_upper_ch = lowest_index(out_upper);
  wire [MCD_CH_W-1:0] out_first_ch = lowest_index(out_nonempty);
  wire [MCD_CH_W-1:0] out_grant_ch = (|out_upper) ? out_upper_ch : out_first_ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last_q   <= {MCD_CH_W{1'b0}};
      out_rd_vld_q <= 1'b0;
      out_rd_ch_q  <= {MCD_CH_W{1'b0}};
    end else begin
      out_rd_vld_q <= out_grant_vld;
      if (out_grant_vld) begin
        out_last_q  <= out_grant_ch;
        out_rd_ch_q <= out_grant_ch;
      end
    end
  end

  // fifo state per channel
  wire [N-1:0] out_write_vec;
  wire [N*PW-1:0] out_wr_ptr_vec;
  wire [N*PW-1:0] out_rd_ptr_vec;
  wire [N*LANE_W-1:0] out_item_lane_vec;

  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N*PW-1:0] out_fifo_count;
  wire [N-1:0] out_fifo_write;
  wire [N-1:0] out_fifo_read;
  wire [N-1:0] out_fifo_drop_mode;
  wire [N-1:0] out_fifo_restart;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar ch;
  genvar lane;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch

      // lane 0 first, a second lane for the same channel is dropped
      reg out_item_vld;
      reg out_item_extra;
      reg out_item_restart;
      reg [LANE_W-1:0] out_item_lane;
      integer ln;
      always @(*) begin
        out_item_vld = 1'b0;
        out_item_extra = 1'b0;
        out_item_lane = {LANE_W{1'b0}};
        out_item_restart = 1'b0;
        for (ln = L - 1; ln >= 0; ln = ln - 1) begin
          if (demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch) begin
            out_item_extra = out_item_vld;
            out_item_vld = 1'b1;
            out_item_restart = demap_hdr[ln*MCD_HDR_W+MCD_HDR_RESTART];
            out_item_lane = ln[LANE_W-1:0];
          end
        end
      end

      reg [PW-1:0] out_wr_ptr_q;
      reg [PW-1:0] out_rd_ptr_q;
      reg out_drop_mode_q;
      reg out_drop_q;
      wire [PW-1:0] out_count = out_wr_ptr_q - out_rd_ptr_q;
      wire out_full = (out_count == FULL_COUNT);
      wire out_write = out_item_vld & ~out_full &
           (~out_drop_mode_q | out_item_restart) & ~ctl_out_drop[ch];
      wire out_drop_now = (out_item_vld & ~out_write) | out_item_extra;
      wire out_read = out_grant_vld && (out_grant_ch == ch);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_wr_ptr_q <= {PW{1'b0}};
          out_rd_ptr_q <= {PW{1'b0}};
          out_drop_mode_q <= 1'b0;
          out_drop_q <= 1'b0;
        end else begin
          if (out_write) begin
            out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
          end
          if (out_read) begin
            out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
          end
          if (ctl_out_drop[ch] || (out_item_vld && out_full)) begin
            out_drop_mode_q <= 1'b1;
          end else if (out_write && out_item_restart) begin
            out_drop_mode_q <= 1'b0;
          end
          out_drop_q <= out_drop_now;
        end
      end

      assign out_write_vec[ch] = out_write;
      assign out_wr_ptr_vec[ch*PW+:PW] = out_wr_ptr_q;
      assign out_rd_ptr_vec[ch*PW+:PW] = out_rd_ptr_q;
      assign out_item_lane_vec[ch*LANE_W+:LANE_W] = out_item_lane;
      assign out_nonempty[ch] = (out_count != {PW{1'b0}});
      assign out_fifo_count[ch*PW+:PW] = out_count;
      assign out_fifo_write[ch] = out_write;
      assign out_fifo_read[ch] = out_read;
      assign out_fifo_drop_mode[ch] = out_drop_mode_q;
      assign out_fifo_restart[ch] = out_item_restart;
      assign out_drop[ch] = out_drop_q;
      assign out_half[ch] = (out_count <= HALF_COUNT);
    end
  endgenerate

  // one ram per lane holds the fifos of every channel, at channel * DEPTH + pointer
  wire [RAM_AW-1:0] out_ram_raddr = {
    out_grant_ch[CH_AW-1:0], out_rd_ptr_vec[out_grant_ch*PW+:MCD_OUT_AW]
  };
  wire [L*EW-1:0] out_ram_rdata;

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      wire [MCD_CH_W-1:0] out_lane_ch = demap_hdr[lane*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W];
      reg out_lane_write;
      reg [RAM_AW-1:0] out_lane_waddr;
      integer n;

      always @(*) begin
        out_lane_write = 1'b0;
        out_lane_waddr = {RAM_AW{1'b0}};
        for (n = 0; n < N; n = n + 1) begin
          if (out_lane_ch == n[MCD_CH_W-1:0]) begin
            out_lane_write = demap_vld[lane] && out_write_vec[n] &&
                (out_item_lane_vec[n*LANE_W+:LANE_W] == lane);
            out_lane_waddr = {n[CH_AW-1:0], out_wr_ptr_vec[n*PW+:MCD_OUT_AW]};
          end
        end
      end

      wire [EW-1:0] out_lane_entry = {
        demap_slip[lane],
        demap_hdr[lane*MCD_HDR_W+MCD_HDR_RESTART],
        demap_lock[lane],
        demap_hdr[lane*MCD_HDR_W+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W],
        demap_llr[lane*MCD_LLR_WORD_W+:MCD_LLR_WORD_W]
      };

      // read address meets write address only when the fifo is empty or full,
      // neither of which reads and writes
      mcd_ram_1r1w #(
          .DW(EW),
          .DEPTH(N * MCD_OUT_DEPTH)
      ) u_fifo (
          .clk(clk),
          .we(out_lane_write),
          .waddr(out_lane_waddr),
          .wdata(out_lane_entry),
          .re(out_grant_vld),
          .raddr(out_ram_raddr),
          .rdata(out_ram_rdata[lane*EW+:EW])
      );
    end

    // with two lanes, the lane that wrote each entry picks the ram to read
    if (L > 1) begin : g_loc
      reg [LANE_W-1:0] out_loc_q[0:N*MCD_OUT_DEPTH-1];
      reg [LANE_W-1:0] out_rd_loc_q;
      integer n;

      always @(posedge clk) begin
        for (n = 0; n < N; n = n + 1) begin
          if (out_write_vec[n]) begin
            out_loc_q[{
              n[CH_AW-1:0], out_wr_ptr_vec[n*PW+:MCD_OUT_AW]
            }] <= out_item_lane_vec[n*LANE_W+:LANE_W];
          end
        end
        out_rd_loc_q <= out_loc_q[out_ram_raddr];
      end

      assign out_rd_data = out_ram_rdata[out_rd_loc_q*EW+:EW];
    end else begin : g_one
      assign out_rd_data = out_ram_rdata;
    end
  endgenerate

  // output queue
  wire out_pop = m_axis_tvalid & m_axis_tready;
  wire [MCD_CH_W+EW-1:0] out_queue_in = {out_rd_ch_q, out_rd_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_queue_head_q  <= {MCD_OUT_QPTR_W{1'b0}};
      out_queue_tail_q  <= {MCD_OUT_QPTR_W{1'b0}};
      out_queue_count_q <= {MCD_OUT_QPTR_W{1'b0}};
    end else begin
      if (out_rd_vld_q) begin
        out_queue_tail_q <= (out_queue_tail_q == QUEUE_LAST) ? {MCD_OUT_QPTR_W{1'b0}} :
             out_queue_tail_q + 1'b1;
      end
      if (out_pop) begin
        out_queue_head_q <= (out_queue_head_q == QUEUE_LAST) ? {MCD_OUT_QPTR_W{1'b0}} :
             out_queue_head_q + 1'b1;
      end
      out_queue_count_q <= out_queue_count_q + {1'b0, out_rd_vld_q} - {1'b0, out_pop};
    end
  end

  always @(posedge clk) begin
    if (out_rd_vld_q) begin
      out_queue_q[out_queue_tail_q] <= out_queue_in;
    end
  end

  // beat fields
  wire [MCD_CH_W+EW-1:0] out_head = out_queue_q[out_queue_head_q];
  wire [MCD_LLR_WORD_W-1:0] out_head_llr = out_head[MCD_LLR_WORD_W-1:0];

  assign m_axis_tvalid = (out_queue_count_q != {MCD_OUT_QPTR_W{1'b0}});
  assign m_axis_tdest = out_head[EW+:MCD_CH_W];
  assign m_axis_tuser[MCD_TUSER_EPOCH_LSB+:MCD_EPOCH_W] = out_head[MCD_OUT_EPOCH_LSB+:MCD_EPOCH_W];
  assign m_axis_tuser[MCD_TUSER_LOCK] = out_head[MCD_OUT_LOCK];
  assign m_axis_tuser[MCD_TUSER_RESTART] = out_head[MCD_OUT_RESTART];
  assign m_axis_tuser[MCD_TUSER_SLIP] = out_head[MCD_OUT_SLIP];

  // each llr sign-extended to its own byte of tdata
  genvar llr;
  generate
    for (llr = 0; llr < BEAT_LLRS; llr = llr + 1) begin : g_tdata
      wire [MCD_LLR_W-1:0] out_llr = out_head_llr[llr*MCD_LLR_W+:MCD_LLR_W];
      assign m_axis_tdata[llr*LLR_SLOT_W+:LLR_SLOT_W] = {
        {(LLR_SLOT_W - MCD_LLR_W) {out_llr[MCD_LLR_W-1]}}, out_llr
      };
    end
  endgenerate

endmodule
