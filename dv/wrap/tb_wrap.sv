// Testbench of the RAM wrappers, their macro models and the clock gate model.
module tb_wrap;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int RAMS = 7;

  logic clk = 1'b0;
  logic run = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  bind sfx_ram_1r1w sfx_ram_chk #(
      .ADDR_W(ADDR_W)
  ) u_ram_chk (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .ren  (ren),
      .raddr(raddr)
  );

  // ---------------------------------------------------------------------------
  // RAM SHAPES
  // ---------------------------------------------------------------------------
  int unsigned ram_errors[RAMS];
  int unsigned ram_reads [RAMS];

  // flops
  tb_wrap_ram_1p #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_1p_flops (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[0]),
      .reads (ram_reads[0])
  );

  // filter way
  tb_wrap_ram_1p #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_1p_2048x39 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[1]),
      .reads (ram_reads[1])
  );

  // two fakeram7_64x256 columns
  tb_wrap_ram_1p #(
      .DEPTH(64),
      .WIDTH(300)
  ) u_1p_64x300 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[2]),
      .reads (ram_reads[2])
  );

  tb_wrap_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(40)
  ) u_1r1w_flops (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[3]),
      .reads (ram_reads[3])
  );

  // tracker data buffer
  tb_wrap_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(256)
  ) u_1r1w_128x256 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[4]),
      .reads (ram_reads[4])
  );

  // snoop and eviction buffers
  tb_wrap_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_1r1w_64x256 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[5]),
      .reads (ram_reads[5])
  );

  // replay buffer
  tb_wrap_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(304)
  ) u_1r1w_64x304 (
      .clk   (clk),
      .run   (run),
      .errors(ram_errors[6]),
      .reads (ram_reads[6])
  );

  // ---------------------------------------------------------------------------
  // CLOCK GATE
  // ---------------------------------------------------------------------------
  logic              gate_en = 1'b0;
  logic              gate_test_en = 1'b0;
  logic              gclk;
  logic        [7:0] source = '0;
  logic        [7:0] gated_q = '0;
  logic        [7:0] reference_q = '0;
  int unsigned       gclk_edges = 0;
  int unsigned       expected_edges = 0;
  int unsigned       gate_errors = 0;

  sfx_clock_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(gate_test_en),
      .gclk   (gclk)
  );

  // The enable comes from a flop on clk, like every group request.
  always @(posedge clk) begin
    source <= source + 8'd1;
    gate_en <= $urandom_range(99) < 40;
    gate_test_en <= $urandom_range(99) < 5;
    if (gate_en || gate_test_en) begin
      reference_q <= source;
      expected_edges <= expected_edges + 1;
    end
  end

  always @(posedge gclk) begin
    gated_q <= source;
    gclk_edges <= gclk_edges + 1;
  end

  always @(negedge clk) begin
    if (gated_q !== reference_q || gclk_edges != expected_edges) begin
      gate_errors <= gate_errors + 1;
      $display("clock gate: q %h, expected %h, edges %0d, expected %0d", gated_q, reference_q,
               gclk_edges, expected_edges);
    end
  end

  // Enable pulses in the low phase must not reach gclk.
  always @(negedge clk) begin
    #1;
    if (gclk !== 1'b0) begin
      gate_errors <= gate_errors + 1;
      $display("clock gate: gclk high while clk is low");
    end
  end

  // ---------------------------------------------------------------------------
  // POWER MANAGER
  // ---------------------------------------------------------------------------
  // Each group clock must tick exactly in the cycles whose request, force-on
  // bit or reset was set before the edge.
  localparam int GROUPS = sfx_pkg::GROUPS;
  localparam int WAYS = sfx_pkg::FILTER_WAYS;

  logic                     pm_rst_n = 1'b0;
  logic        [GROUPS-1:0] ot_req = '0;
  logic        [GROUPS-1:0] it_req = '0;
  logic        [GROUPS-1:0] force_on = '0;
  logic        [GROUPS-1:0] ot_gclk;
  logic        [GROUPS-1:0] it_gclk;
  logic        [  WAYS-1:0] way_retain_in = '0;
  logic        [  WAYS-1:0] way_retain;
  int unsigned              ot_ticks           [GROUPS];
  int unsigned              it_ticks           [GROUPS];
  int unsigned              ot_expected        [GROUPS];
  int unsigned              it_expected        [GROUPS];
  int unsigned              pm_errors = 0;

  sfx_cfg_if pm_cfg (
      .clk  (clk),
      .rst_n(pm_rst_n)
  );

  assign pm_cfg.group_force_on = force_on;

  sfx_pkg::pm_state_e link_pm[1];

  initial link_pm[0] = sfx_pkg::PM_ACTIVE;

  sfx_power_mgr u_power_mgr (
      .clk          (clk),
      .rst_n        (pm_rst_n),
      .cfg          (pm_cfg.user),
      .ot_group_req (ot_req),
      .ot_group_clk (ot_gclk),
      .it_group_req (it_req),
      .it_group_clk (it_gclk),
      .way_empty    (way_retain_in),
      .way_retain_in(way_retain_in),
      .way_retain   (way_retain),
      .link_pm      (link_pm)
  );

  always @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (ot_req[g] || force_on[g] || !pm_rst_n) begin
        ot_expected[g] <= ot_expected[g] + 1;
      end
      if (it_req[g] || force_on[g] || !pm_rst_n) begin
        it_expected[g] <= it_expected[g] + 1;
      end
    end
    // requests are sparse, as at low load
    for (int g = 0; g < GROUPS; g++) begin
      ot_req[g] <= $urandom_range(99) < 10;
      it_req[g] <= $urandom_range(99) < 10;
    end
    force_on <= ($urandom_range(99) < 2) ? GROUPS'($urandom()) : force_on;
    pm_rst_n <= (cycle > 8) && !(cycle > CYCLES / 2 && cycle < CYCLES / 2 + 4);
    way_retain_in <= WAYS'($urandom());
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_count
    always @(posedge ot_gclk[g]) ot_ticks[g] <= ot_ticks[g] + 1;
    always @(posedge it_gclk[g]) it_ticks[g] <= it_ticks[g] + 1;
  end

  always @(negedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (ot_ticks[g] != ot_expected[g] || it_ticks[g] != it_expected[g]) begin
        pm_errors <= pm_errors + 1;
        $display("power manager: group %0d ticks %0d/%0d, expected %0d/%0d", g, ot_ticks[g],
                 it_ticks[g], ot_expected[g], it_expected[g]);
      end
    end
    if (way_retain !== way_retain_in) begin
      pm_errors <= pm_errors + 1;
      $display("power manager: retention %h, expected %h", way_retain, way_retain_in);
    end
  end

  initial begin
    for (int g = 0; g < GROUPS; g++) begin
      ot_ticks[g] = 0;
      it_ticks[g] = 0;
      ot_expected[g] = 0;
      it_expected[g] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned failures;

    void'($urandom(32'd1207));
    repeat (4) @(posedge clk);
    run <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    run <= 1'b0;
    repeat (4) @(posedge clk);

    failures = gate_errors + pm_errors;
    if (gclk_edges < CYCLES / 4) begin
      $display("clock gate: only %0d gated edges", gclk_edges);
      failures++;
    end
    for (int r = 0; r < RAMS; r++) begin
      failures += ram_errors[r];
      if (ram_reads[r] < CYCLES / 4) begin
        $display("ram %0d: only %0d reads checked", r, ram_reads[r]);
        failures++;
      end
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
      $fatal(1);
    end
    $finish;
  end

endmodule
