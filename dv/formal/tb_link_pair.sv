// Random run of the formal link pair in Verilator, with the concurrent checker bound in.
module tb_link_pair;
  import sfx_pkg::*;

  int seed = 1;
  int cycles = 20000;
  int error_rate = 1000;  // one flit in error_rate is lost or corrupted in each direction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [VCS-1:0] offer = '0;
  logic evict_space = 1'b0;
  logic [1:0] take_ready = '0;
  logic [1:0] free_entry = '0;
  logic [1:0] drop = '0;
  logic [1:0] corrupt = '0;
  logic go_quiet = 1'b0;
  logic [SEQ_W-1:0] watched_seq;

  sfx_link_pair_fv #(
      .PROOF(0)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .offer       (offer),
      .evict_space (evict_space),
      .take_ready  (take_ready),
      .free_entry  (free_entry),
      .drop        (drop),
      .corrupt     (corrupt),
      .go_quiet    (go_quiet),
      .replay_limit(8'd8),
      .watched_seq (watched_seq)
  );

  // STIMULUS
  // Inputs change on the falling edge. An offer that was not taken at the
  // last rising edge stays up.
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("error_rate=%d", error_rate));
    void'($urandom(seed));
    watched_seq = SEQ_W'($urandom_range(0, 63));
    @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int v = 0; v < VCS; v++) begin
        if (!dut.stalled[v]) offer[v] = $urandom_range(0, 99) < 40;
      end
      evict_space = $urandom_range(0, 1) == 1;
      take_ready = 2'($urandom_range(0, 3));
      free_entry = 2'($urandom_range(0, 3));
      for (int s = 0; s < 2; s++) begin
        drop[s] = $urandom_range(0, error_rate - 1) == 0;
        corrupt[s] = $urandom_range(0, error_rate - 1) == 0;
      end
      go_quiet = c > cycles - 2000;
    end

    // DRAIN
    take_ready = '1;
    free_entry = '1;
    drop = '0;
    corrupt = '0;
    repeat (500) begin
      @(negedge clk);
      offer = offer & dut.stalled;
      offer[VC_DAT] = dut.sent[VC_DAT][0] || dut.stalled[VC_DAT];
    end

    if (dut.limit_hit_a || dut.limit_hit_b) begin
      $display("FAIL: replay limit reached");
      $fatal(1);
    end
    for (int v = 0; v < VCS; v++) begin
      $display("tb_link_pair: VC %0d sent %0d delivered %0d", v, dut.sent[v], dut.delivered[v]);
      if (dut.delivered[v] != dut.sent[v]) begin
        $display("FAIL: VC %0d lost messages", v);
        $fatal(1);
      end
    end
    $display("PASS");
    $finish;
  end

endmodule
