`timescale 1ns / 1ps

module tb;

  localparam integer PULSES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  wire  rst_n_out;
  always #1.25 clk = ~clk;

  mcd_rst_sync u_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_out)
  );

  string test_name;
  int seed;

  task automatic fail(input string why);
    $display("TEST FAILED: %s (seed %0d, %0.3f ns)", why, seed, $realtime);
    $fatal(1, why);
  endtask

  // clock edges since rst_n rose
  realtime edge_time = -1.0;
  int high_edges = 0;
  bit cleared = 1'b0;

  always @(posedge clk) begin
    edge_time = $realtime;
    if (rst_n && high_edges < 3) high_edges++;
  end

  always @(posedge rst_n) high_edges = 0;

  always @(negedge rst_n) begin
    cleared = 1'b1;
    #0.1;
    if (rst_n_out !== 1'b0) fail("rst_n_out not low once rst_n fell");
  end

  // the logic leaves reset only on the second clock edge after rst_n rises
  always @(posedge rst_n_out) begin
    if ($realtime > 0.0) begin
      if ($realtime != edge_time) fail("rst_n_out rose between clock edges");
      if (high_edges != 2)
        fail($sformatf("rst_n_out rose on clock edge %0d after rst_n", high_edges));
    end
  end

  always @(posedge clk) begin
    #0.1;
    if (!rst_n && cleared && rst_n_out !== 1'b0) fail("rst_n_out high while rst_n is low");
    if (rst_n && high_edges >= 2 && rst_n_out !== 1'b1)
      fail("rst_n_out low from the second clock edge after rst_n rose");
  end

  // rst_n low for a fraction of a cycle to several cycles and high for up to
  // four edges, so that many pulses land inside the synchronizer release. Every
  // rise is an odd multiple of 50 ps from a clock edge, so never on one.
  task automatic pulses(input int count);
    repeat (count) begin
      @(posedge clk);
      #(0.2 + 0.1 * $urandom_range(20));
      rst_n = 1'b0;
      if ($urandom_range(1)) begin
        #(0.05 + 0.1 * $urandom_range(30));
      end else begin
        repeat ($urandom_range(1, 4)) @(posedge clk);
        #(0.25 + 0.1 * $urandom_range(19));
      end
      rst_n = 1'b1;
      repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rst_sync_release";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    case (test_name)
      "rst_sync_release": begin
        // an edge at once, so that flops that powered up high are cleared
        rst_n = 1'b1;
        #0.5 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
      "rst_sync_powerup_high": begin
        // Both flops are loaded high while rst_n stays low with no falling edge,
        // which is how a low pulse too short to clear them looks in RTL
        // simulation. rst_n rises before the first clock edge.
        u_sync.rst_meta_q = 1'b1;
        u_sync.rst_sync_q = 1'b1;
        #0.8 rst_n = 1'b1;
      end
      default: fail({"unknown test ", test_name});
    endcase

    repeat (4) @(posedge clk);
    #0.2;
    if (rst_n_out !== 1'b1) fail("rst_n_out not high four edges after rst_n rose");

    pulses(PULSES);
    repeat (4) @(posedge clk);
    #0.2;
    if (rst_n_out !== 1'b1) fail("rst_n_out not high after the last pulse");
    $display("TEST PASSED");
    $finish;
  end

endmodule
