// Unit testbench of the PHY beat adapter: two adapters back to back.
module tb_phy_beat;
  import sfx_pkg::*;

  localparam int LANES = FLIT_W / 2;
  localparam int MAX_LATENCY = 32;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int seed = 1;
  int latency = 1;
  int bounce = 0;
  int power = 0;
  int early_wake = 0;
  int ack_on = -1;  // beat arriving with the acknowledgement: 0, 1, or 2 for none
  int flits = 5000;
  int errors = 0;
  bit lossy = 1'b0;  // flits on their way may be dropped

  logic link_up = 1'b0;
  pm_state_e pm_req = PM_ACTIVE;  // receiving end
  logic pm_ack = 1'b1;
  bit quiet = 1'b0;  // the source sends nothing
  bit drop_next = 1'b0;  // the PHY drops the next beat
  logic tx_valid;
  flit_t tx_flit;
  logic rx_valid;
  flit_t rx_flit;
  logic phy_tx_valid;
  logic [LANES-1:0] phy_tx_data;
  logic phy_rx_valid;
  logic [LANES-1:0] phy_rx_data;
  logic unused_valid;
  flit_t unused_flit;
  logic unused_tx_valid;
  logic [LANES-1:0] unused_tx_data;

  // sending side
  sfx_phy_beat u_send (
      .clk         (clk),
      .rst_n       (rst_n),
      .phy_link_up (link_up),
      .phy_pm_req  (PM_ACTIVE),
      .phy_pm_ack  (1'b1),
      .tx_valid    (tx_valid),
      .tx_flit     (tx_flit),
      .rx_valid    (unused_valid),
      .rx_flit     (unused_flit),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_data (phy_tx_data),
      .phy_rx_valid(1'b0),
      .phy_rx_data ('0)
  );

  // receiving side
  sfx_phy_beat u_receive (
      .clk         (clk),
      .rst_n       (rst_n),
      .phy_link_up (link_up),
      .phy_pm_req  (pm_req),
      .phy_pm_ack  (pm_ack),
      .tx_valid    (1'b0),
      .tx_flit     ('0),
      .rx_valid    (rx_valid),
      .rx_flit     (rx_flit),
      .phy_tx_valid(unused_tx_valid),
      .phy_tx_data (unused_tx_data),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data (phy_rx_data)
  );

  // PHY MODEL
  // A delay line in beats. It empties while the link is down, as a retrained
  // PHY would.
  logic valid_line[MAX_LATENCY];
  logic first_line[MAX_LATENCY];  // the beat is a beat 0
  logic [LANES-1:0] data_line[MAX_LATENCY];

  always @(posedge clk) begin
    valid_line[0] <= phy_tx_valid && link_up && !drop_next;
    first_line[0] <= tx_valid;
    data_line[0]  <= phy_tx_data;
    for (int i = 1; i < MAX_LATENCY; i++) begin
      valid_line[i] <= valid_line[i-1] && link_up;
      first_line[i] <= first_line[i-1];
      data_line[i]  <= data_line[i-1];
    end
  end

  assign phy_rx_valid = valid_line[latency-1] && link_up;
  assign phy_rx_data  = data_line[latency-1];

  // SOURCE AND SCOREBOARD
  flit_t expected[$];
  int sent = 0;
  int received = 0;
  bit gap = 1'b0;

  function automatic flit_t random_flit();
    flit_t f;
    for (int w = 0; w < (FLIT_W + 31) / 32; w++) begin
      f = (f << 32) | flit_t'($urandom());
    end
    return f;
  endfunction

  // A flit every two cycles at most, as the transmitter sends, with random
  // idle slots.
  always @(posedge clk) begin
    if (!rst_n || !link_up || sent >= flits || quiet) begin
      tx_valid <= 1'b0;
      gap      <= 1'b0;
    end else if (gap) begin
      tx_valid <= 1'b0;
      gap      <= 1'b0;
    end else if ($urandom_range(0, 3) != 0) begin
      flit_t f;
      f = random_flit();
      tx_valid <= 1'b1;
      tx_flit  <= f;
      expected.push_back(f);
      sent++;
      gap <= 1'b1;
    end else begin
      tx_valid <= 1'b0;
    end
  end

  // DROP WINDOW
  // From a settled acknowledgement of standby or sleep up to the first cycle
  // without a valid beat, no beat may complete a flit.
  pm_state_e pm_req_q = PM_ACTIVE;
  bit dropping = 1'b0;
  bit drop_window;

  assign drop_window = (pm_req != PM_ACTIVE && pm_req == pm_req_q && pm_ack) || dropping;

  always @(posedge clk) begin
    pm_req_q <= pm_req;
    dropping <= link_up && phy_rx_valid && drop_window;
    if (rst_n && rx_valid && drop_window) begin
      $error("flit completed from a beat that arrived in the drop window");
      errors++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rx_valid) begin
      if (expected.size() == 0) begin
        $error("flit received with none outstanding");
        errors++;
      end else begin
        while (lossy && expected.size() > 1 && rx_flit != expected[0]) void'(expected.pop_front());
        if (rx_flit != expected[0]) begin
          $error("flit %0d received wrong", received);
          errors++;
        end
        void'(expected.pop_front());
        received++;
      end
    end
  end

  initial begin
    string test;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("bounce=%d", bounce));
    void'($value$plusargs("power=%d", power));
    void'($value$plusargs("early_wake=%d", early_wake));
    void'($value$plusargs("ack_on=%d", ack_on));
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (latency < 1 || latency > MAX_LATENCY) $fatal(1, "latency must be 1 to %0d", MAX_LATENCY);
    if (ack_on >= 0 && latency < 2) $fatal(1, "ack_on needs a latency of 2 or more");
    void'($urandom(seed));
    for (int i = 0; i < MAX_LATENCY; i++) valid_line[i] = 1'b0;
    tx_valid = 1'b0;
    tx_flit  = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    link_up <= 1'b1;

    if (bounce != 0) begin
      // Flits in flight when the link falls are lost, and the rest must
      // arrive whole after it rises again.
      repeat (1000 + $urandom_range(0, 1)) @(posedge clk);
      link_up <= 1'b0;
      repeat (latency + 3) @(posedge clk);
      expected.delete();
      repeat (5) @(posedge clk);
      link_up <= 1'b1;
    end

    if (power != 0) begin
      // The PHY drops the beat 1 of the last flit before a standby entry,
      // and framing must restart at the first beat after the exit.
      repeat (500) @(posedge clk);
      quiet = 1'b1;
      repeat (latency + 8) @(posedge clk);
      quiet = 1'b0;
      while (!(tx_valid === 1'b1)) @(posedge clk);
      quiet = 1'b1;
      drop_next = 1'b1;
      @(posedge clk);
      drop_next = 1'b0;
      void'(expected.pop_back());
      repeat (latency + 2) @(posedge clk);
      pm_req <= PM_STANDBY;
      @(posedge clk);
      pm_ack <= 1'b1;
      repeat (20) @(posedge clk);
      pm_req <= PM_ACTIVE;
      pm_ack <= 1'b0;
      repeat (3) @(posedge clk);
      pm_ack <= 1'b1;
      quiet = 1'b0;
    end

    if (early_wake != 0) begin
      // The receiving end enters standby while flits are on their way and asks
      // to leave in the next cycle. The flits in flight are dropped, and those
      // sent after the exit must arrive whole.
      repeat (700 + $urandom_range(0, 1)) @(posedge clk);
      quiet = 1'b1;
      lossy = 1'b1;
      pm_req <= PM_STANDBY;
      @(posedge clk);
      pm_ack <= 1'b1;
      repeat (2) @(posedge clk);
      pm_req <= PM_ACTIVE;
      pm_ack <= 1'b0;
      repeat (latency + 3) @(posedge clk);
      expected.delete();
      lossy = 1'b0;
      repeat (30) @(posedge clk);
      pm_ack <= 1'b1;
      quiet = 1'b0;
    end

    if (ack_on >= 0) begin
      // The standby request waits for its acknowledgement while flits keep
      // arriving. The acknowledgement comes with a beat 1, a beat 0 or no
      // beat, as chosen, and everything on the way is dropped from there.
      repeat (600 + $urandom_range(0, 1)) @(posedge clk);
      pm_req <= PM_STANDBY;
      pm_ack <= 1'b0;
      repeat (4 + $urandom_range(0, 3)) @(posedge clk);
      forever begin
        @(negedge clk);
        if (ack_on == 2 && !valid_line[latency-2]) break;
        if (ack_on != 2 && valid_line[latency-2] && first_line[latency-2] == (ack_on == 0)) break;
      end
      @(posedge clk);
      pm_ack <= 1'b1;
      quiet  = 1'b1;
      lossy  = 1'b1;
      repeat (latency + 4) @(posedge clk);
      pm_req <= PM_ACTIVE;
      pm_ack <= 1'b0;
      repeat (3) @(posedge clk);
      pm_ack <= 1'b1;
      expected.delete();
      lossy = 1'b0;
      quiet = 1'b0;
    end

    while (sent < flits) @(posedge clk);
    repeat (2 * latency + 8) @(posedge clk);

    $display("%s: %0d flits sent, %0d received", test, sent, received);
    if (expected.size() != 0) begin
      $error("%0d flits never arrived", expected.size());
      errors++;
    end
    if (received < flits / 2) begin
      $error("too few flits received");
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

  bind sfx_phy_beat sfx_phy_beat_chk u_beat_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .phy_link_up (phy_link_up),
      .tx_valid    (tx_valid),
      .tx_second   (tx_second),
      .phy_tx_valid(phy_tx_valid),
      .phy_rx_valid(phy_rx_valid),
      .rx_second   (rx_second),
      .rx_valid    (rx_valid),
      .phy_low     (phy_low)
  );

endmodule
