// Idle testbench of four quad bridges: link-up, credits and per-link power states.
module tb_quad_idle;
  import sfx_pkg::*;

  localparam int SOCKETS = 4;
  localparam int LINKS = SOCKETS - 1;
  localparam int LANES = FLIT_W / 2;
  localparam int MAX_LATENCY = 32;
  localparam int PAIRS = SOCKETS * LINKS / 2;
  localparam int STANDBY_ENTRY = 8;
  localparam int SLEEP_ENTRY = 32;
  localparam int STANDBY_EXIT = 32;
  localparam int SLEEP_EXIT = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int seed = 1;
  int latency = 1;
  int stagger = 0;
  int noise = 1;  // random receive lanes while an end's phy_link_up is low
  int late_end = 0;  // end 1 rises in the cycle the first beat from end 0 arrives
  int up_in_reset = 0;  // phy_link_up high through reset and in its first cycle
  int cycles = 6000;
  int errors = 0;
  int now = 0;

  // ---------------------------------------------------------------------------
  // BRIDGES
  // ---------------------------------------------------------------------------
  logic [LINKS-1:0] tx_valid[SOCKETS];
  logic [LINKS*LANES-1:0] tx_data[SOCKETS];
  logic [LINKS-1:0] rx_valid[SOCKETS];
  logic [LINKS*LANES-1:0] rx_data[SOCKETS];
  logic [LINKS-1:0] link_up[SOCKETS];
  logic [2*LINKS-1:0] pm_req[SOCKETS];
  logic [LINKS-1:0] pm_ack[SOCKETS];
  logic [LINKS-1:0] wake[SOCKETS];

  for (genvar s = 0; s < SOCKETS; s++) begin : g_socket
    logic [REQUESTERS-1:0] unused_req_credit;
    logic unused_snp_credit;
    logic unused_rsp_credit;
    logic unused_dat_credit;
    logic unused_req_valid;
    logic [FAB_REQ_W-1:0] unused_req;
    logic unused_snp_valid;
    logic [FAB_SNP_W-1:0] unused_snp;
    logic unused_rsp_valid;
    logic [FAB_RSP_W-1:0] unused_rsp;
    logic unused_dat_valid;
    logic [FAB_DAT_W-1:0] unused_dat;
    logic [31:0] unused_prdata;
    logic unused_pready;
    logic unused_pslverr;
    logic irq;
    logic [FILTER_WAYS-1:0] unused_retain;

    sfx_quad u_quad (
        .clk               (clk),
        .rst_n             (rst_n),
        .rst_platform      (1'b1),
        .socket_id         (SOCKET_W'(s)),
        .fab_req_in_valid  (1'b0),
        .fab_req_in        ('0),
        .fab_req_in_credit (unused_req_credit),
        .fab_snp_in_valid  (1'b0),
        .fab_snp_in        ('0),
        .fab_snp_in_credit (unused_snp_credit),
        .fab_rsp_in_valid  (1'b0),
        .fab_rsp_in        ('0),
        .fab_rsp_in_credit (unused_rsp_credit),
        .fab_dat_in_valid  (1'b0),
        .fab_dat_in        ('0),
        .fab_dat_in_credit (unused_dat_credit),
        .fab_req_out_valid (unused_req_valid),
        .fab_req_out       (unused_req),
        .fab_req_out_credit(1'b0),
        .fab_wb_out_credit (1'b0),
        .fab_snp_out_valid (unused_snp_valid),
        .fab_snp_out       (unused_snp),
        .fab_snp_out_credit(1'b0),
        .fab_rsp_out_valid (unused_rsp_valid),
        .fab_rsp_out       (unused_rsp),
        .fab_rsp_out_credit(1'b0),
        .fab_dat_out_valid (unused_dat_valid),
        .fab_dat_out       (unused_dat),
        .fab_dat_out_credit(1'b0),
        .phy_tx_valid      (tx_valid[s]),
        .phy_tx_data       (tx_data[s]),
        .phy_rx_valid      (rx_valid[s]),
        .phy_rx_data       (rx_data[s]),
        .phy_link_up       (link_up[s]),
        .phy_pm_req        (pm_req[s]),
        .phy_pm_ack        (pm_ack[s]),
        .phy_wake          (wake[s]),
        .apb_psel          (1'b0),
        .apb_penable       (1'b0),
        .apb_pwrite        (1'b0),
        .apb_paddr         ('0),
        .apb_pwdata        ('0),
        .apb_prdata        (unused_prdata),
        .apb_pready        (unused_pready),
        .apb_pslverr       (unused_pslverr),
        .irq               (irq),
        .filter_way_retain (unused_retain)
    );
  end

  // ---------------------------------------------------------------------------
  // LINK PAIRS
  // ---------------------------------------------------------------------------
  // Written from the numbering rule: link l of socket s meets socket
  // (s + 1 + l) mod 4, on that socket's link (s - peer - 1) mod 4.
  function automatic int peer_of(int s, int l);
    return (s + 1 + l) % SOCKETS;
  endfunction

  function automatic int peer_link(int s, int l);
    return (s - peer_of(s, l) - 1 + 2 * SOCKETS) % SOCKETS;
  endfunction

  typedef enum int {
    PHY_ACTIVE,
    PHY_ENTERING,
    PHY_LOW,
    PHY_EXITING
  } phy_power_e;

  // one PHY per link pair, end 0 at the lower socket
  int pair_socket[PAIRS][2];
  int pair_link[PAIRS][2];
  phy_power_e power[PAIRS];
  logic [1:0] state[PAIRS];
  logic [1:0] target[PAIRS];
  int timer[PAIRS];
  int up_at[PAIRS];
  logic line_valid[PAIRS][2][MAX_LATENCY];
  logic [LANES-1:0] line_data[PAIRS][2][MAX_LATENCY];
  logic low_acked[PAIRS][2];
  int entries[PAIRS][3];
  bit beat_seen[PAIRS];  // end 1 has seen a beat from end 0
  logic noise_valid[SOCKETS][LINKS];
  logic [LANES-1:0] noise_data[SOCKETS][LINKS];

  always @(negedge clk)
    for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++) begin
      noise_valid[s][l] <= 1'($urandom);
      for (int w = 0; w < LANES; w += 32) noise_data[s][l][w+:32] <= $urandom;
    end

  function automatic logic [1:0] req_of(int p, int e);
    return pm_req[pair_socket[p][e]][2*pair_link[p][e]+:2];
  endfunction

  initial begin
    int p;
    p = 0;
    for (int s = 0; s < SOCKETS; s++) begin
      for (int l = 0; l < LINKS; l++) begin
        if (peer_of(s, l) > s) begin
          pair_socket[p] = '{s, peer_of(s, l)};
          pair_link[p]   = '{l, peer_link(s, l)};
          if (peer_of(peer_of(s, l), peer_link(s, l)) != s) $fatal(1, "link numbering broken");
          p++;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SOCKETS; s++) begin
      pm_ack[s] = '0;
      wake[s] = '0;
      link_up[s] = '0;
      rx_valid[s] = '0;
      rx_data[s] = '0;
    end
    for (int p = 0; p < PAIRS; p++) begin
      for (int e = 0; e < 2; e++) begin
        int s;
        int l;
        s = pair_socket[p][e];
        l = pair_link[p][e];
        pm_ack[s][l] = rst_n && req_of(p, e) == state[p];
        wake[s][l] = power[p] == PHY_EXITING && req_of(p, e) == state[p];
        link_up[s][l] = (rst_n || up_in_reset != 0) && now >= up_at[p];
        if (late_end != 0 && e == 1) link_up[s][l] = link_up[s][l] && (beat_seen[p] || line_valid[p][0][latency-1]);
        if (noise != 0 && (!link_up[s][l] || !rst_n)) begin
          rx_valid[s][l] = noise_valid[s][l];
          rx_data[s][l*LANES+:LANES] = noise_data[s][l];
        end else begin
          rx_valid[s][l] = line_valid[p][1-e][latency-1];
          rx_data[s][l*LANES+:LANES] = line_data[p][1-e][latency-1];
        end
      end
    end
  end

  // Beats travel while the PHY is not low and not in reset, and the end that
  // sends a beat after the PHY acknowledged its low state is in error.
  always @(posedge clk) begin
    now <= now + 1;
    for (int p = 0; p < PAIRS; p++) if (rst_n && line_valid[p][0][latency-1]) beat_seen[p] <= 1;
    for (int p = 0; p < PAIRS; p++) begin
      for (int e = 0; e < 2; e++) begin
        int s;
        int l;
        s = pair_socket[p][e];
        l = pair_link[p][e];
        line_valid[p][e][0] <= rst_n && tx_valid[s][l] && power[p] != PHY_LOW;
        line_data[p][e][0]  <= tx_data[s][l*LANES+:LANES];
        for (int i = 1; i < MAX_LATENCY; i++) begin
          line_valid[p][e][i] <= line_valid[p][e][i-1];
          line_data[p][e][i]  <= line_data[p][e][i-1];
        end
        low_acked[p][e] <= pm_ack[s][l] && req_of(p, e) != PM_ACTIVE;
        if (rst_n && tx_valid[s][l] && low_acked[p][e]) begin
          $error("socket %0d link %0d sends after its low state was acknowledged", s, l);
          errors++;
        end
      end

      if (!rst_n) begin
        power[p] <= PHY_ACTIVE;
        state[p] <= PM_ACTIVE;
        timer[p] <= 0;
      end else begin
        case (power[p])
          PHY_ACTIVE:
          if (req_of(p, 0) == req_of(p, 1) && req_of(p, 0) != PM_ACTIVE) begin
            power[p]  <= PHY_ENTERING;
            target[p] <= req_of(p, 0);
            timer[p]  <= req_of(p, 0) == PM_SLEEP ? SLEEP_ENTRY : STANDBY_ENTRY;
          end
          PHY_ENTERING:
          if (req_of(p, 0) != target[p] || req_of(p, 1) != target[p]) begin
            power[p] <= PHY_ACTIVE;
          end else if (timer[p] <= 1) begin
            power[p] <= PHY_LOW;
            state[p] <= target[p];
            entries[p][target[p]]++;
          end else begin
            timer[p] <= timer[p] - 1;
          end
          PHY_LOW:
          if (req_of(p, 0) != state[p] || req_of(p, 1) != state[p]) begin
            power[p] <= PHY_EXITING;
            timer[p] <= state[p] == PM_SLEEP ? SLEEP_EXIT : STANDBY_EXIT;
          end
          PHY_EXITING:
          if (timer[p] <= 1) begin
            power[p] <= PHY_ACTIVE;
            state[p] <= PM_ACTIVE;
          end else begin
            timer[p] <= timer[p] - 1;
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE AND CHECKS
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("stagger=%d", stagger));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("noise=%d", noise));
    void'($value$plusargs("late_end=%d", late_end));
    void'($value$plusargs("up_in_reset=%d", up_in_reset));
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (latency < 1 || latency > MAX_LATENCY) $fatal(1, "latency must be 1 to %0d", MAX_LATENCY);
    void'($urandom(seed));
    for (int p = 0; p < PAIRS; p++) begin
      up_at[p] = up_in_reset != 0 ? 0 : 8 + (stagger != 0 ? $urandom_range(0, 1500) : 0);
      beat_seen[p] = 0;
      entries[p] = '{0, 0, 0};
      for (int e = 0; e < 2; e++) begin
        low_acked[p][e] = 1'b0;
        for (int i = 0; i < MAX_LATENCY; i++) line_valid[p][e][i] = 1'b0;
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);

    check_links();
    for (int p = 0; p < PAIRS; p++) begin
      $display("%s: socket %0d link %0d and socket %0d link %0d: %0d standby and %0d sleep entries",
               test, pair_socket[p][0], pair_link[p][0], pair_socket[p][1], pair_link[p][1],
               entries[p][PM_STANDBY], entries[p][PM_SLEEP]);
      if (entries[p][PM_SLEEP] == 0 || state[p] != PM_SLEEP) begin
        $error("link pair %0d did not reach sleep", p);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Every link is alive and holds the peer's full initial credits. The
  // credit counters are read through the hierarchy, because no port shows
  // them.
  `define SFX_LINK_CHECK(S, L) \
    begin \
      if (g_socket[S].u_quad.u_bridge.link_fatal[L]) begin \
        $error("socket %0d link %0d is fatal", S, L); \
        errors++; \
      end \
      if (g_socket[S].u_quad.u_bridge.g_link[L].u_link.u_tx.u_credit.credit[VC_REQ] != 7'(link_req_credits(SOCKETS)) || \
          g_socket[S].u_quad.u_bridge.g_link[L].u_link.u_tx.u_credit.credit[VC_SNP] != 7'(link_snp_credits(SOCKETS)) || \
          g_socket[S].u_quad.u_bridge.g_link[L].u_link.u_tx.u_credit.credit[VC_RSP] != 7'(LINK_RSP_CREDITS) || \
          g_socket[S].u_quad.u_bridge.g_link[L].u_link.u_tx.u_credit.credit[VC_DAT] != 7'(LINK_DAT_CREDITS)) begin \
        $error("socket %0d link %0d lacks initial credits", S, L); \
        errors++; \
      end \
    end

  task automatic check_links();
    `SFX_LINK_CHECK(0, 0)
    `SFX_LINK_CHECK(0, 1)
    `SFX_LINK_CHECK(0, 2)
    `SFX_LINK_CHECK(1, 0)
    `SFX_LINK_CHECK(1, 1)
    `SFX_LINK_CHECK(1, 2)
    `SFX_LINK_CHECK(2, 0)
    `SFX_LINK_CHECK(2, 1)
    `SFX_LINK_CHECK(2, 2)
    `SFX_LINK_CHECK(3, 0)
    `SFX_LINK_CHECK(3, 1)
    `SFX_LINK_CHECK(3, 2)
  endtask

  initial begin
    repeat (cycles + 1000) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", cycles + 1000);
  end

endmodule
