module mcd_out_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tdest,
    m_axis_tuser,
    demap_vld,
    demap_hdr,
    fifo_count,
    fifo_write,
    fifo_read,
    fifo_drop_mode,
    fifo_restart,
    queue_count_q
);

  `include "mcd_defs.vh"
  `include "mcd_out_defs.vh"

  localparam integer PTR_W = MCD_OUT_PTR_W;
  localparam integer DEPTH = MCD_OUT_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [MCD_TDATA_W-1:0] m_axis_tdata;
  input logic [MCD_CH_W-1:0] m_axis_tdest;
  input logic [MCD_TUSER_W-1:0] m_axis_tuser;
  input logic [NUM_LANES-1:0] demap_vld;
  input logic [NUM_LANES*MCD_HDR_W-1:0] demap_hdr;
  input logic [NUM_CHANNELS*PTR_W-1:0] fifo_count;
  input logic [NUM_CHANNELS-1:0] fifo_write;
  input logic [NUM_CHANNELS-1:0] fifo_read;
  input logic [NUM_CHANNELS-1:0] fifo_drop_mode;
  input logic [NUM_CHANNELS-1:0] fifo_restart;
  input logic [MCD_OUT_QPTR_W-1:0] queue_count_q;

  // axi4-stream rules
  property p_hold;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tdest
    ) && $stable(
        m_axis_tuser
    );
  endproperty
  a_hold :
  assert property (p_hold)
  else $error("m_axis beat changed before tready");

  // sampled mid-cycle, because a reset that is low from time zero acts at the first edge
  always @(negedge clk) begin
    if (!rst_n) begin
      a_reset_valid : assert (!m_axis_tvalid);
    end
  end

  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= MCD_OUT_QUEUE);

  a_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tdest < NUM_CHANNELS);

  // fifo bounds
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_ch
      wire [PTR_W-1:0] count = fifo_count[ch*PTR_W+:PTR_W];
      a_count :
      assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) fifo_write[ch] |-> count < DEPTH);
      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) fifo_read[ch] |-> count != 0);
      a_drop_mode :
      assert property (@(posedge clk) disable iff (!rst_n)
          fifo_write[ch] && fifo_drop_mode[ch] |-> fifo_restart[ch]);
    end
  endgenerate

  // one lane per channel and cycle
  generate
    if (NUM_LANES > 1) begin : g_two
      a_one_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(demap_vld[0] && demap_vld[1] &&
            demap_hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == demap_hdr[MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W]));
    end
  endgenerate

  // design review cases
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_cover
      for (genvar ln = 0; ln < NUM_LANES; ln = ln + 1) begin : g_lane
        c_full_drop :
        cover property (@(posedge clk) disable iff (!rst_n)
            demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch && fifo_count[ch*PTR_W+:PTR_W] == DEPTH);
      end
    end
  endgenerate

endmodule

bind mcd_out mcd_out_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES(NUM_LANES)
) u_mcd_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tdest(m_axis_tdest),
    .m_axis_tuser(m_axis_tuser),
    .demap_vld(demap_vld),
    .demap_hdr(demap_hdr),
    .fifo_count(out_fifo_count),
    .fifo_write(out_fifo_write),
    .fifo_read(out_fifo_read),
    .fifo_drop_mode(out_fifo_drop_mode),
    .fifo_restart(out_fifo_restart),
    .queue_count_q(out_queue_count_q)
);
