// Unit testbench of the receive hold queue: order, no loss, credits.
module tb_link_rx_hold;
  import sfx_pkg::*;

  localparam int DEPTH = LINK_DAT_CREDITS;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int seed = 1;
  int ready_rate = 50;
  int bursty = 0;
  int messages = 20000;
  int errors = 0;

  logic in_valid;
  link_dat_t in_data;
  logic out_valid;
  link_dat_t out_data;
  logic out_ready;
  logic taken;
  logic busy;

  sfx_link_rx_hold #(
      .T    (link_dat_t),
      .DEPTH(DEPTH),
      .RAM_W(BEAT_W)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_ready(out_ready),
      .taken    (taken),
      .busy     (busy)
  );

  // SENDER
  // It holds the peer's credits and sends whenever it has one, as a link
  // receiver delivers whatever the peer sent.
  int credits = DEPTH;
  int sent = 0;
  int received = 0;
  int held_max = 0;
  link_dat_t expected[$];
  bit pause = 1'b0;

  function automatic link_dat_t random_dat();
    link_dat_t d;
    d = link_dat_t'(LINK_DAT_W'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    }));
    d.data[31:0] = 32'(sent);
    return d;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // busy shows the queue before this edge's handshake
      if (busy && expected.size() == 0) begin
        $error("busy with nothing held");
        errors++;
      end
      if (taken != (out_valid && out_ready)) begin
        $error("taken does not match the handshake");
        errors++;
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data != expected[0]) begin
          $error("message %0d out of order or unknown", received);
          errors++;
        end else begin
          void'(expected.pop_front());
        end
        received++;
      end
      if (taken) credits++;
      if (expected.size() > held_max) held_max = expected.size();
    end

    if (bursty != 0 && $urandom_range(0, 99) < 3) pause = !pause;
    if (rst_n && credits > 0 && sent < messages && !pause && $urandom_range(0, 3) != 0) begin
      link_dat_t d;
      d = random_dat();
      in_valid <= 1'b1;
      in_data  <= d;
      expected.push_back(d);
      credits--;
      sent++;
    end else begin
      in_valid <= 1'b0;
    end
    out_ready <= $urandom_range(0, 99) < ready_rate;
  end

  initial begin
    string test;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready=%d", ready_rate));
    void'($value$plusargs("bursty=%d", bursty));
    void'($value$plusargs("messages=%d", messages));
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    void'($urandom(seed));
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (received < messages) @(posedge clk);
    repeat (8) @(posedge clk);
    $display("%s: %0d sent, %0d received, at most %0d held", test, sent, received, held_max);
    if (credits != DEPTH || busy || out_valid) begin
      $error("credits %0d of %0d back, busy %0b", credits, DEPTH, busy);
      errors++;
    end
    if (ready_rate < 50 && held_max < DEPTH / 2) begin
      $error("the queue never filled, so the test shows little");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

endmodule
