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
  reg [MCD_CH_W+EW-1:0] queue_q[0:MCD_OUT_QUEUE-1];
  reg [MCD_OUT_QPTR_W-1:0] queue_head_q;
  reg [MCD_OUT_QPTR_W-1:0] queue_tail_q;
  reg [MCD_OUT_QPTR_W-1:0] queue_count_q;
  reg rd_vld_q;
  reg [MCD_CH_W-1:0] rd_ch_q;
  wire [EW-1:0] rd_data;

  // round robin over non-empty fifos
  wire [N-1:0] nonempty;
  reg [MCD_CH_W-1:0] last_q;
  wire [N-1:0] after_last = ~(({{(N - 1) {1'b0}}, 1'b1} << last_q) |
      (({{(N - 1) {1'b0}}, 1'b1} << last_q) - 1'b1));
  wire [N-1:0] upper = nonempty & after_last;
  wire grant_vld = (|nonempty) &&
      ({1'b0, queue_count_q} + {{MCD_OUT_QPTR_W{1'b0}}, rd_vld_q} < QUEUE_SIZE);
  wire [MCD_CH_W-1:0] grant_ch = (|upper) ? lowest_index(upper) : lowest_index(nonempty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q   <= {MCD_CH_W{1'b0}};
      rd_vld_q <= 1'b0;
      rd_ch_q  <= {MCD_CH_W{1'b0}};
    end else begin
      rd_vld_q <= grant_vld;
      if (grant_vld) begin
        last_q  <= grant_ch;
        rd_ch_q <= grant_ch;
      end
    end
  end

  // fifo state per channel
  wire [N-1:0] write_vec;
  wire [N*PW-1:0] wr_ptr_vec;
  wire [N*PW-1:0] rd_ptr_vec;
  wire [N*LANE_W-1:0] item_lane_vec;

  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N*PW-1:0] fifo_count;
  wire [N-1:0] fifo_write;
  wire [N-1:0] fifo_read;
  wire [N-1:0] fifo_drop_mode;
  wire [N-1:0] fifo_restart;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar ch;
  genvar lane;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch

      // lane 0 first, a second lane for the same channel is dropped
      reg item_vld;
      reg item_extra;
      reg item_restart;
      reg [LANE_W-1:0] item_lane;
      integer ln;
      always @(*) begin
        item_vld = 1'b0;
        item_extra = 1'b0;
        item_lane = {LANE_W{1'b0}};
        item_restart = 1'b0;
        for (ln = L - 1; ln >= 0; ln = ln - 1) begin
          if (demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch) begin
            item_extra = item_vld;
            item_vld = 1'b1;
            item_restart = demap_hdr[ln*MCD_HDR_W+MCD_HDR_RESTART];
            item_lane = ln[LANE_W-1:0];
          end
        end
      end

      reg [PW-1:0] wr_ptr_q;
      reg [PW-1:0] rd_ptr_q;
      reg drop_mode_q;
      reg drop_q;
      wire [PW-1:0] count = wr_ptr_q - rd_ptr_q;
      wire full = (count == FULL_COUNT);
      wire restart = item_restart;
      wire write = item_vld & ~full & (~drop_mode_q | restart) & ~ctl_out_drop[ch];
      wire drop = (item_vld & ~write) | item_extra;
      wire read = grant_vld && (grant_ch == ch);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {PW{1'b0}};
          rd_ptr_q <= {PW{1'b0}};
          drop_mode_q <= 1'b0;
          drop_q <= 1'b0;
        end else begin
          if (write) begin
            wr_ptr_q <= wr_ptr_q + 1'b1;
          end
          if (read) begin
            rd_ptr_q <= rd_ptr_q + 1'b1;
          end
          if (ctl_out_drop[ch] || (item_vld && full)) begin
            drop_mode_q <= 1'b1;
          end else if (write && restart) begin
            drop_mode_q <= 1'b0;
          end
          drop_q <= drop;
        end
      end

      assign write_vec[ch] = write;
      assign wr_ptr_vec[ch*PW+:PW] = wr_ptr_q;
      assign rd_ptr_vec[ch*PW+:PW] = rd_ptr_q;
      assign item_lane_vec[ch*LANE_W+:LANE_W] = item_lane;
      assign nonempty[ch] = (count != {PW{1'b0}});
      assign fifo_count[ch*PW+:PW] = count;
      assign fifo_write[ch] = write;
      assign fifo_read[ch] = read;
      assign fifo_drop_mode[ch] = drop_mode_q;
      assign fifo_restart[ch] = restart;
      assign out_drop[ch] = drop_q;
      assign out_half[ch] = (count <= HALF_COUNT);
    end
  endgenerate

  // one ram per lane holds the fifos of every channel, at channel * DEPTH + pointer
  wire [RAM_AW-1:0] ram_raddr = {grant_ch[CH_AW-1:0], rd_ptr_vec[grant_ch*PW+:MCD_OUT_AW]};
  wire [  L*EW-1:0] ram_rdata;

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      wire [MCD_CH_W-1:0] lane_ch = demap_hdr[lane*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W];
      reg lane_write;
      reg [RAM_AW-1:0] lane_waddr;
      integer n;

      always @(*) begin
        lane_write = 1'b0;
        lane_waddr = {RAM_AW{1'b0}};
        for (n = 0; n < N; n = n + 1) begin
          if (lane_ch == n[MCD_CH_W-1:0]) begin
            lane_write = demap_vld[lane] && write_vec[n] &&
                (item_lane_vec[n*LANE_W+:LANE_W] == lane);
            lane_waddr = {n[CH_AW-1:0], wr_ptr_vec[n*PW+:MCD_OUT_AW]};
          end
        end
      end

      wire [EW-1:0] lane_entry = {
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
          .we(lane_write),
          .waddr(lane_waddr),
          .wdata(lane_entry),
          .re(grant_vld),
          .raddr(ram_raddr),
          .rdata(ram_rdata[lane*EW+:EW])
      );
    end

    // with two lanes, the lane that wrote each entry picks the ram to read
    if (L > 1) begin : g_loc
      reg [LANE_W-1:0] loc_q[0:N*MCD_OUT_DEPTH-1];
      reg [LANE_W-1:0] rd_loc_q;
      integer n;

      always @(posedge clk) begin
        for (n = 0; n < N; n = n + 1) begin
          if (write_vec[n]) begin
            loc_q[{n[CH_AW-1:0], wr_ptr_vec[n*PW+:MCD_OUT_AW]}] <= item_lane_vec[n*LANE_W+:LANE_W];
          end
        end
        rd_loc_q <= loc_q[ram_raddr];
      end

      assign rd_data = ram_rdata[rd_loc_q*EW+:EW];
    end else begin : g_one
      assign rd_data = ram_rdata;
    end
  endgenerate

  // output queue
  wire pop = m_axis_tvalid & m_axis_tready;
  wire [MCD_CH_W+EW-1:0] queue_in = {rd_ch_q, rd_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= {MCD_OUT_QPTR_W{1'b0}};
      queue_tail_q  <= {MCD_OUT_QPTR_W{1'b0}};
      queue_count_q <= {MCD_OUT_QPTR_W{1'b0}};
    end else begin
      if (rd_vld_q) begin
        queue_tail_q <= (queue_tail_q == QUEUE_LAST) ? {MCD_OUT_QPTR_W{1'b0}} : queue_tail_q + 1'b1;
      end
      if (pop) begin
        queue_head_q <= (queue_head_q == QUEUE_LAST) ? {MCD_OUT_QPTR_W{1'b0}} : queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {1'b0, rd_vld_q} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    if (rd_vld_q) begin
      queue_q[queue_tail_q] <= queue_in;
    end
  end

  // beat fields
  wire [MCD_CH_W+EW-1:0] head = queue_q[queue_head_q];
  wire [MCD_LLR_WORD_W-1:0] head_llr = head[MCD_LLR_WORD_W-1:0];

  assign m_axis_tvalid = (queue_count_q != {MCD_OUT_QPTR_W{1'b0}});
  assign m_axis_tdest = head[EW+:MCD_CH_W];
  assign m_axis_tuser = {
    head[MCD_OUT_SLIP],
    head[MCD_OUT_RESTART],
    head[MCD_OUT_LOCK],
    head[MCD_OUT_EPOCH_LSB+:MCD_EPOCH_W]
  };
  assign m_axis_tdata = {
    {2{head_llr[17]}},
    head_llr[17:12],
    {2{head_llr[11]}},
    head_llr[11:6],
    {2{head_llr[5]}},
    head_llr[5:0]
  };

endmodule
