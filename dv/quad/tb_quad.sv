// Four quad bridges, fully connected by six PHY models, with the system models of the duo testbench.
module tb_quad;
  import sfx_pkg::*;
  import tb_sys_pkg::*;

  localparam int SOCKETS = 4;
  localparam int LINKS = SOCKETS - 1;
  localparam int BEATS = 2;
  localparam int LANE_W = FLIT_W / BEATS;
  localparam int PAIRS = SOCKETS * LINKS / 2;
  localparam int ID_VALUE = 32'h5346_5842;
  localparam int BUILD_VALUE = 32'h1040_4034;

  // TOPOLOGY
  // Link l of socket s meets socket (s + 1 + l) mod 4.
  function automatic int peer_of(int s, int l);
    return (s + 1 + l) % SOCKETS;
  endfunction

  function automatic int link_to(int s, int t);
    return (t - s - 1 + 2 * SOCKETS) % SOCKETS;
  endfunction

  // Pairs in the order 01, 02, 03, 12, 13, 23.
  function automatic int pair_low(int p);
    int k;
    k = 0;
    for (int a = 0; a < SOCKETS; a++)
    for (int b = a + 1; b < SOCKETS; b++) begin
      if (k == p) return a;
      k++;
    end
    return 0;
  endfunction

  function automatic int pair_high(int p);
    int k;
    k = 0;
    for (int a = 0; a < SOCKETS; a++)
    for (int b = a + 1; b < SOCKETS; b++) begin
      if (k == p) return b;
      k++;
    end
    return 0;
  endfunction

  function automatic int pair_of(int s, int t);
    for (int p = 0; p < PAIRS; p++)
    if ((pair_low(p) == s && pair_high(p) == t) || (pair_low(p) == t && pair_high(p) == s)) return p;
    return -1;
  endfunction

  logic clk = 0;
  logic rst_n = 0;
  logic rst_platform = 1;
  always #1 clk = ~clk;

  // FABRIC SIGNALS
  logic                           req_in_valid  [SOCKETS];
  logic        [   FAB_REQ_W-1:0] req_in        [SOCKETS];
  logic        [  REQUESTERS-1:0] req_in_credit [SOCKETS];
  logic                           snp_in_valid  [SOCKETS];
  logic        [   FAB_SNP_W-1:0] snp_in        [SOCKETS];
  logic                           snp_in_credit [SOCKETS];
  logic                           rsp_in_valid  [SOCKETS];
  logic        [   FAB_RSP_W-1:0] rsp_in        [SOCKETS];
  logic                           rsp_in_credit [SOCKETS];
  logic                           dat_in_valid  [SOCKETS];
  logic        [   FAB_DAT_W-1:0] dat_in        [SOCKETS];
  logic                           dat_in_credit [SOCKETS];
  logic                           req_out_valid [SOCKETS];
  logic        [   FAB_REQ_W-1:0] req_out       [SOCKETS];
  logic                           req_out_credit[SOCKETS];
  logic                           wb_out_credit [SOCKETS];
  logic                           snp_out_valid [SOCKETS];
  logic        [   FAB_SNP_W-1:0] snp_out       [SOCKETS];
  logic                           snp_out_credit[SOCKETS];
  logic                           rsp_out_valid [SOCKETS];
  logic        [   FAB_RSP_W-1:0] rsp_out       [SOCKETS];
  logic                           rsp_out_credit[SOCKETS];
  logic                           dat_out_valid [SOCKETS];
  logic        [   FAB_DAT_W-1:0] dat_out       [SOCKETS];
  logic                           dat_out_credit[SOCKETS];

  // PHY, APB AND SIDEBAND SIGNALS
  logic        [       LINKS-1:0] tx_valid      [SOCKETS];
  logic        [LINKS*LANE_W-1:0] tx_data       [SOCKETS];
  logic        [       LINKS-1:0] rx_valid      [SOCKETS];
  logic        [LINKS*LANE_W-1:0] rx_data       [SOCKETS];
  logic        [       LINKS-1:0] link_up       [SOCKETS];
  logic        [     2*LINKS-1:0] pm_req        [SOCKETS];
  logic        [       LINKS-1:0] pm_ack        [SOCKETS];
  logic        [       LINKS-1:0] wake          [SOCKETS];
  logic                           psel          [SOCKETS];
  logic                           penable       [SOCKETS];
  logic                           pwrite        [SOCKETS];
  logic        [            11:0] paddr         [SOCKETS];
  logic        [            31:0] pwdata        [SOCKETS];
  logic        [            31:0] prdata        [SOCKETS];
  logic                           pready        [SOCKETS];
  logic                           pslverr       [SOCKETS];
  logic                           irq           [SOCKETS];
  logic        [ FILTER_WAYS-1:0] way_retain    [SOCKETS];
  logic                           bridge_reset  [SOCKETS] = '{default: 0};  // reset of one bridge alone
  logic                           bridge_rst_n  [SOCKETS];

  tb_ref_model                    ref_model;
  tb_fabric                       fabric        [SOCKETS];

  // LINK STATISTICS
  // Copies of the monitors and PHY models of each direction, indexed by the
  // transmitting socket and its link, so that tests can loop over them.
  localparam int PROBES = 4;
  line_addr_t probe_line[PROBES] = '{default: '1};  // lines whose REQ and BI headers are counted
  longint link_sent[SOCKETS][LINKS][VCS];  // first-time messages by VC
  longint link_returned[SOCKETS][LINKS][VCS];  // credits returned to the peer by VC
  longint link_flits[SOCKETS][LINKS][4];
  longint link_replayed[SOCKETS][LINKS];
  longint link_replay_requests[SOCKETS][LINKS];
  longint link_gaps[SOCKETS][LINKS];
  longint link_err_comps[SOCKETS][LINKS];
  longint link_back_invalidations[SOCKETS][LINKS];
  longint link_corrupted[SOCKETS][LINKS];
  longint link_ctl[SOCKETS][LINKS][8];  // link flits by link_ctl_e
  int probe_requests[SOCKETS][LINKS][PROBES];
  int probe_back_invalidations[SOCKETS][LINKS][PROBES];
  int phy_spread = 0;  // +phy_spread=N gives the directions latencies from L to L + N
  int phy_latency_set[SOCKETS][LINKS] = '{default: 0};  // per direction, 0 keeps the latency

  // PHY outputs by transmitting socket and link, wired to the receivers.
  logic phy_out_valid[SOCKETS][LINKS];
  logic [LANE_W-1:0] phy_out_data[SOCKETS][LINKS];
  logic pair_ack[PAIRS][2];
  logic pair_wake[PAIRS][2];
  int beat_trace = 0;  // prints every beat sent and received until it counts down to zero
  int phy_drop_low = 0;
  bit phy_silent[SOCKETS][LINKS] = '{default: 0};  // the direction loses every flit whole

  // PHY LINK-UP AND RECEIVE NOISE
  // +link_up_mode=0 raises phy_link_up at both ends in the first cycle after
  // reset, 1 keeps it high through a platform reset, and 2 raises the lower
  // socket's end in the first cycle and the other end only in the cycle in
  // which the first beat from the lower end arrives there.
  //
  // A bridge must ignore its receive lanes in reset, while phy_link_up is low
  // and while it is isolated, so the PHY drives noise there. Noise comes as
  // whole flits of two consecutive beats. Half of them carry a good CRC and a
  // quarter of those sequence number 0, which a bridge that listened would
  // accept as its first flit. +phy_noise=N sets the noise flits per mille of
  // the free flit slots, 0 turns the noise off.
  int link_up_mode = 0;
  int phy_noise = 500;
  bit late_up[SOCKETS][LINKS] = '{default: 0};  // end waits for the first beat to rise
  bit isolated[SOCKETS] = '{default: 0};
  longint unsigned noise_state = 64'h2545_F491_4F6C_DD1D;  // own stream, so tb_rng runs as before
  logic noise_window[SOCKETS][LINKS];
  logic rx_noise_valid[SOCKETS][LINKS];
  logic [LANE_W-1:0] rx_noise_data[SOCKETS][LINKS];
  logic [LANE_W-1:0] noise_upper[SOCKETS][LINKS];  // beat 1 of the noise flit under way
  bit noise_second[SOCKETS][LINKS] = '{default: 0};
  logic bridge_rst_n_seen[SOCKETS] = '{default: 0};  // bridge reset as sampled in the last cycle
  longint noise_beats[SOCKETS];
  longint first_cycle_beats[SOCKETS];  // beats in the first cycle after a reset

  function automatic longint unsigned noise_next();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 7;
    noise_state ^= noise_state << 17;
    return noise_state;
  endfunction

  function automatic logic [FLIT_W-1:0] noise_flit();
    logic [FLIT_W-1:0] flit;
    flit_trailer_t trailer;
    for (int k = 0; k < FLIT_W; k += 64) flit[k+:64] = noise_next();
    if (noise_next() % 2 == 0) begin
      trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
      if (noise_next() % 4 == 0) trailer.seq = '0;
      flit[FLIT_W-1:FLIT_PAYLOAD_W] = trailer;
      trailer.crc = tb_crc16({flit[FLIT_PAYLOAD_W+31:FLIT_PAYLOAD_W], flit[FLIT_PAYLOAD_W-1:0]});
      flit[FLIT_W-1:FLIT_PAYLOAD_W] = trailer;
    end
    return flit;
  endfunction

  // A beat 0 of noise always comes in the first cycle after a reset.
  always @(posedge clk)
    for (int s = 0; s < SOCKETS; s++) begin
      for (int l = 0; l < LINKS; l++) begin
        if (bridge_rst_n[s] === 1'b1 && !bridge_rst_n_seen[s] && rx_valid[s][l] === 1'b1) first_cycle_beats[s]++;
        if (noise_window[s][l] && rx_valid[s][l] === 1'b1) noise_beats[s]++;
        if (noise_second[s][l]) begin
          rx_noise_valid[s][l] <= 1'b1;
          rx_noise_data[s][l] <= noise_upper[s][l];
          noise_second[s][l] = 0;
        end else if (bridge_rst_n[s] !== 1'b1 || noise_next() % 1000 < phy_noise) begin
          logic [FLIT_W-1:0] flit;
          flit = noise_flit();
          rx_noise_valid[s][l] <= 1'b1;
          rx_noise_data[s][l] <= flit[LANE_W-1:0];
          noise_upper[s][l] = flit[FLIT_W-1:LANE_W];
          noise_second[s][l] = 1;
        end else begin
          rx_noise_valid[s][l] <= 1'b0;
          rx_noise_data[s][l] <= LANE_W'(noise_next());
        end
      end
      bridge_rst_n_seen[s] <= bridge_rst_n[s];
    end

  always_comb begin
    for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++) begin
      noise_window[s][l] = phy_noise != 0 && (link_up[s][l] !== 1'b1 || bridge_rst_n[s] !== 1'b1 || isolated[s]);
      if (noise_window[s][l]) begin
        rx_valid[s][l] = rx_noise_valid[s][l];
        rx_data[s][l*LANE_W+:LANE_W] = rx_noise_data[s][l];
      end else begin
        rx_valid[s][l] = phy_out_valid[peer_of(s, l)][link_to(peer_of(s, l), s)];
        rx_data[s][l*LANE_W+:LANE_W] = phy_out_data[peer_of(s, l)][link_to(peer_of(s, l), s)];
      end
      pm_ack[s][l] = pair_ack[pair_of(s, peer_of(s, l))][s<peer_of(s, l)?0 : 1];
      wake[s][l] = pair_wake[pair_of(s, peer_of(s, l))][s<peer_of(s, l)?0 : 1];
    end
  end

  always @(posedge clk) if (beat_trace > 0) beat_trace <= beat_trace - 1;

  // BRIDGES
  for (genvar s = 0; s < SOCKETS; s++) begin : g_socket
    logic bridge_platform;
    assign bridge_rst_n[s] = rst_n && !bridge_reset[s];
    assign bridge_platform = bridge_reset[s] ? 1'b0 : rst_platform;

    sfx_quad u_quad (
        .clk(clk),
        .rst_n(bridge_rst_n[s]),
        .rst_platform(bridge_platform),
        .socket_id(SOCKET_W'(s)),
        .fab_req_in_valid(req_in_valid[s]),
        .fab_req_in(req_in[s]),
        .fab_req_in_credit(req_in_credit[s]),
        .fab_snp_in_valid(snp_in_valid[s]),
        .fab_snp_in(snp_in[s]),
        .fab_snp_in_credit(snp_in_credit[s]),
        .fab_rsp_in_valid(rsp_in_valid[s]),
        .fab_rsp_in(rsp_in[s]),
        .fab_rsp_in_credit(rsp_in_credit[s]),
        .fab_dat_in_valid(dat_in_valid[s]),
        .fab_dat_in(dat_in[s]),
        .fab_dat_in_credit(dat_in_credit[s]),
        .fab_req_out_valid(req_out_valid[s]),
        .fab_req_out(req_out[s]),
        .fab_req_out_credit(req_out_credit[s]),
        .fab_wb_out_credit(wb_out_credit[s]),
        .fab_snp_out_valid(snp_out_valid[s]),
        .fab_snp_out(snp_out[s]),
        .fab_snp_out_credit(snp_out_credit[s]),
        .fab_rsp_out_valid(rsp_out_valid[s]),
        .fab_rsp_out(rsp_out[s]),
        .fab_rsp_out_credit(rsp_out_credit[s]),
        .fab_dat_out_valid(dat_out_valid[s]),
        .fab_dat_out(dat_out[s]),
        .fab_dat_out_credit(dat_out_credit[s]),
        .phy_tx_valid(tx_valid[s]),
        .phy_tx_data(tx_data[s]),
        .phy_rx_valid(rx_valid[s]),
        .phy_rx_data(rx_data[s]),
        .phy_link_up(link_up[s]),
        .phy_pm_req(pm_req[s]),
        .phy_pm_ack(pm_ack[s]),
        .phy_wake(wake[s]),
        .apb_psel(psel[s]),
        .apb_penable(penable[s]),
        .apb_pwrite(pwrite[s]),
        .apb_paddr(paddr[s]),
        .apb_pwdata(pwdata[s]),
        .apb_prdata(prdata[s]),
        .apb_pready(pready[s]),
        .apb_pslverr(pslverr[s]),
        .irq(irq[s]),
        .filter_way_retain(way_retain[s])
    );

    // PHY DIRECTIONS AND LINK MONITORS
    // Each direction is named after its transmitter.
    for (genvar l = 0; l < LINKS; l++) begin : g_link
      localparam int PEER = peer_of(s, l);
      localparam int PEER_LINK = link_to(PEER, s);
      localparam string LINK_NAME = $sformatf("link %0d->%0d", s, PEER);

      tb_phy #(
          .BEATS(BEATS)
      ) u_phy (
          .clk(clk),
          .tx_valid(tx_valid[s][l]),
          .tx_data(tx_data[s][l*LANE_W+:LANE_W]),
          .rx_valid(phy_out_valid[s][l]),
          .rx_data(phy_out_data[s][l])
      );

      tb_link_mon #(
          .NAME (LINK_NAME),
          .BEATS(BEATS)
      ) u_mon (
          .clk  (clk),
          .rst_n(bridge_rst_n[s]),
          .link_up(link_up[s][l]),
          .valid(tx_valid[s][l]),
          .flit (tx_data[s][l*LANE_W+:LANE_W])
      );

      always @(posedge clk) begin
        if (beat_trace > 0 && (tx_valid[s][l] === 1'b1 || phy_out_valid[s][l] === 1'b1)) begin
          if (tx_valid[s][l] === 1'b1)
            $display(
                "beat trace: cycle %0d, socket %0d link %0d sends %h", tb_cfg::now, s, l, tx_data[s][l*LANE_W+:LANE_W]
            );
          if (phy_out_valid[s][l] === 1'b1)
            $display(
                "beat trace: cycle %0d, socket %0d link %0d receives %h",
                tb_cfg::now + 1,
                PEER,
                PEER_LINK,
                phy_out_data[s][l]
            );
        end
      end

      // The PHY is reset with the bridges and passes nothing while either
      // end is in reset or its link is down, an end that waits to rise on the
      // first beat counting as up. A bridge's outputs in the first cycle of
      // reset are not yet reset values, so nothing sent then may reach the peer.
      initial u_phy.down = 1;

      // +phy_drop_low makes the PHY drop what is sent while it reports
      // standby or sleep, the beat 1 of the acknowledgement cycle included.
      // phy_silent loses every flit from the next beat 0 on.
      always @(negedge clk)
        u_phy.mute <= (phy_silent[s][l] && (u_phy.mute || u_phy.in_beat == 0)) ||
            (phy_drop_low != 0 && g_pair[pair_of(s, PEER)].u_power.state != PM_ACTIVE);
      always @(negedge clk)
        u_phy.down <= bridge_rst_n[s] !== 1'b1 || bridge_rst_n[PEER] !== 1'b1 ||
            (link_up[s][l] !== 1'b1 && !late_up[s][l]) || (link_up[PEER][PEER_LINK] !== 1'b1 && !late_up[PEER][PEER_LINK]);

      // A late end rises so that it sees the first beat in its first cycle up.
      always @(negedge clk)
        if (late_up[PEER][PEER_LINK] && phy_out_valid[s][l] === 1'b1) begin
          link_up[PEER][PEER_LINK] = 1'b1;
          late_up[PEER][PEER_LINK] = 0;
        end

      initial begin
        wait (ref_model != null);
        if (phy_spread != 0) u_phy.latency = tb_phy_cfg::latency + ((s * LINKS + l) * 7) % (phy_spread + 1);
      end

      // The PHY model takes a new latency only while its link is down.
      always @(negedge clk) if (u_phy.down && phy_latency_set[s][l] != 0) u_phy.latency = phy_latency_set[s][l];

      always @(negedge clk) begin
        for (int v = 0; v < VCS; v++) begin
          link_sent[s][l][v] = u_mon.sent_vc[v];
          link_returned[s][l][v] = u_mon.returned_vc[v];
        end
        for (int k = 0; k < 4; k++) link_flits[s][l][k] = u_mon.flits[k];
        for (int k = 0; k < 8; k++) link_ctl[s][l][k] = u_mon.link_ctl[k];
        link_replayed[s][l] = u_mon.replayed;
        link_replay_requests[s][l] = u_mon.replay_requests;
        link_gaps[s][l] = u_mon.gaps;
        link_err_comps[s][l] = u_mon.rsp_ops[LRSP_ERR_COMP];
        link_back_invalidations[s][l] = u_mon.back_invalidations;
        link_corrupted[s][l] = u_phy.corrupted[0] + u_phy.corrupted[1] + u_phy.corrupted[2] + u_phy.corrupted[3];
        for (int k = 0; k < PROBES; k++) begin
          probe_requests[s][l][k] = u_mon.req_lines.exists(probe_line[k]) ? u_mon.req_lines[probe_line[k]] : 0;
          probe_back_invalidations[s][l][k] = u_mon.bi_lines.exists(probe_line[k]) ? u_mon.bi_lines[probe_line[k]] : 0;
        end
      end
    end
  end

  // PHY POWER STATES
  // One model per link, end 0 at the lower socket number.
  int flit_trace = 0;  // also prints the PHY power state changes
  longint phy_state_cycles[PAIRS][4];
  int pair_power[PAIRS];  // tb_phy_power_e
  int pair_state[PAIRS];  // pm_state_e the PHY is in
  longint pair_sleep_entries[PAIRS];

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    localparam int LOW = pair_low(p);
    localparam int HIGH = pair_high(p);
    localparam int LOW_LINK = link_to(LOW, HIGH);
    localparam int HIGH_LINK = link_to(HIGH, LOW);
    logic [1:0] end_req[2];
    logic end_tx[2];

    assign end_req[0] = pm_req[LOW][2*LOW_LINK+:2];
    assign end_req[1] = pm_req[HIGH][2*HIGH_LINK+:2];
    assign end_tx[0]  = tx_valid[LOW][LOW_LINK];
    assign end_tx[1]  = tx_valid[HIGH][HIGH_LINK];

    tb_phy_power u_power (
        .clk(clk),
        .rst_n(bridge_rst_n[LOW] && bridge_rst_n[HIGH]),
        .trace(flit_trace != 0),
        .pm_req(end_req),
        .tx_valid(end_tx),
        .pm_ack(pair_ack[p]),
        .wake(pair_wake[p])
    );

    always @(posedge clk) begin
      if (rst_n) phy_state_cycles[p][u_power.state]++;
      if (rst_n && u_power.state == PM_SLEEP && pair_state[p] != PM_SLEEP) pair_sleep_entries[p]++;
      pair_power[p] <= int'(u_power.power);
      pair_state[p] <= int'(u_power.state);
    end
  end

  // RESET MONITORS
  bit link_quiet[SOCKETS] = '{default: 0};  // the PHY transmitters must stay off

  for (genvar s = 0; s < SOCKETS; s++) begin : g_reset_mon
    tb_reset_mon #(
        .SOCKET(s),
        .LINKS (LINKS)
    ) u_reset_mon (
        .clk(clk),
        .rst_n(bridge_rst_n[s]),
        .quiet(link_quiet[s]),
        .req_in_credit(req_in_credit[s]),
        .snp_in_credit(snp_in_credit[s]),
        .rsp_in_credit(rsp_in_credit[s]),
        .dat_in_credit(dat_in_credit[s]),
        .req_out_valid(req_out_valid[s]),
        .snp_out_valid(snp_out_valid[s]),
        .rsp_out_valid(rsp_out_valid[s]),
        .dat_out_valid(dat_out_valid[s]),
        .tx_valid(tx_valid[s]),
        .pm_req(pm_req[s]),
        .pready(pready[s]),
        .pslverr(pslverr[s]),
        .irq(irq[s]),
        .way_retain(way_retain[s]),
        .req_in_valid(req_in_valid[s]),
        .snp_in_valid(snp_in_valid[s]),
        .rsp_in_valid(rsp_in_valid[s]),
        .dat_in_valid(dat_in_valid[s]),
        .req_out_credit(req_out_credit[s]),
        .wb_out_credit(wb_out_credit[s]),
        .snp_out_credit(snp_out_credit[s]),
        .rsp_out_credit(rsp_out_credit[s]),
        .dat_out_credit(dat_out_credit[s])
    );
  end

  // LOST LINKS
  // A fall of phy_link_up outside reset, or a transmitter that stops while
  // its link is up and active, which only the replay limit does, is a fatal
  // error of that link. From that cycle the reference model applies the
  // lost-link rule to the two sockets, and the fatal end must raise its
  // interrupt within a few cycles.
  localparam int StopSettle = 8;  // cycles of PM_ACTIVE before a missing beat counts
  localparam int IrqDelay = 4;

  bit link_was_up[SOCKETS][LINKS] = '{default: 0};
  bit link_lost[SOCKETS][LINKS] = '{default: 0};
  int must_send[SOCKETS][LINKS] = '{default: 0};
  int irq_due[SOCKETS] = '{default: 0};

  always @(posedge clk)
    for (int s = 0; s < SOCKETS; s++) begin
      if (irq_due[s] > 0) begin
        if (irq[s] === 1'b1) irq_due[s] = 0;
        else if (--irq_due[s] == 0) tb_error($sformatf("socket %0d: transmitter stopped with no interrupt", s));
      end
      for (int l = 0; l < LINKS; l++) begin
        if (bridge_rst_n[s] !== 1'b1) begin
          link_was_up[s][l] <= 0;
          link_lost[s][l] = 0;
          must_send[s][l] = 0;
          irq_due[s] = 0;
        end else if (link_up[s][l] === 1'b1 && !isolated[s]) begin
          link_was_up[s][l] <= 1;
          must_send[s][l] = link_was_up[s][l] && pm_req[s][2*l+:2] == PM_ACTIVE && pm_ack[s][l] === 1'b1 ?
              must_send[s][l] + 1 : 0;
          if (must_send[s][l] > StopSettle && tx_valid[s][l] !== 1'b1 && !link_lost[s][l]) begin
            link_lost[s][l] = 1;
            irq_due[s] = IrqDelay;
            tb_link_fatal(s, peer_of(s, l), $sformatf("its transmitter on link %0d stopped with the link up and active", l));
            if (ref_model != null) ref_model.lose_link(s, peer_of(s, l));
          end
        end else if (link_was_up[s][l] && !link_lost[s][l]) begin
          link_lost[s][l] = 1;
          tb_link_fatal(s, peer_of(s, l), $sformatf(isolated[s] ? "link %0d is isolated" : "phy_link_up of link %0d fell", l));
          if (ref_model != null) ref_model.lose_link(s, peer_of(s, l));
        end
      end
    end

  // COMPLETION BOUND MONITORS
  for (genvar s = 0; s < SOCKETS; s++) begin : g_bound
    tb_bound_mon #(
        .SOCKET(s)
    ) u_bound (
        .clk(clk),
        .rst_n(bridge_rst_n[s]),
        .req_in_valid(req_in_valid[s]),
        .req_in(req_in[s]),
        .rsp_out_valid(rsp_out_valid[s]),
        .rsp_out(rsp_out[s]),
        .dat_out_valid(dat_out_valid[s]),
        .dat_out(dat_out[s]),
        .snp_out_valid(snp_out_valid[s]),
        .snp_out(snp_out[s]),
        .rsp_in_valid(rsp_in_valid[s]),
        .rsp_in(rsp_in[s]),
        .rsp_in_credit(rsp_in_credit[s]),
        .dat_in_valid(dat_in_valid[s]),
        .dat_in(dat_in[s]),
        .dat_in_credit(dat_in_credit[s]),
        .req_out_valid(req_out_valid[s]),
        .req_out(req_out[s]),
        .req_out_credit(req_out_credit[s]),
        .wb_out_credit(wb_out_credit[s]),
        .snp_out_credit(snp_out_credit[s]),
        .rsp_out_credit(rsp_out_credit[s]),
        .dat_out_credit(dat_out_credit[s])
    );
  end

  // FABRIC MODELS
  bit fabric_run = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SOCKETS; s++) begin
        req_in_valid[s]   <= 0;
        snp_in_valid[s]   <= 0;
        rsp_in_valid[s]   <= 0;
        dat_in_valid[s]   <= 0;
        req_out_credit[s] <= 0;
        wb_out_credit[s]  <= 0;
        snp_out_credit[s] <= 0;
        rsp_out_credit[s] <= 0;
        dat_out_credit[s] <= 0;
      end
    end else if (fabric_run) begin
      tb_cfg::now++;
      tb_fabric::update_hold();
      for (int s = 0; s < SOCKETS; s++) begin
        if (!bridge_reset[s]) begin
          fabric[s].take_credits(req_in_credit[s], snp_in_credit[s], rsp_in_credit[s], dat_in_credit[s]);
          if (req_out_valid[s]) fabric[s].bridge_req(fab_req_t'(req_out[s]));
          if (snp_out_valid[s]) fabric[s].bridge_snoop(fab_snp_t'(snp_out[s]));
          if (rsp_out_valid[s]) fabric[s].bridge_rsp(fab_rsp_t'(rsp_out[s]));
          if (dat_out_valid[s]) fabric[s].bridge_dat(fab_dat_t'(dat_out[s]));
        end
        fabric[s].tick();
        req_in_valid[s] <= fabric[s].req_in_valid;
        req_in[s] <= fabric[s].req_in;
        snp_in_valid[s] <= fabric[s].snp_in_valid;
        snp_in[s] <= fabric[s].snp_in;
        rsp_in_valid[s] <= fabric[s].rsp_in_valid;
        rsp_in[s] <= fabric[s].rsp_in;
        dat_in_valid[s] <= fabric[s].dat_in_valid;
        dat_in[s] <= fabric[s].dat_in;
        req_out_credit[s] <= fabric[s].credit_out[CLASS_REQ];
        wb_out_credit[s] <= fabric[s].credit_out[CLASS_WB];
        snp_out_credit[s] <= fabric[s].credit_out[CLASS_SNP];
        rsp_out_credit[s] <= fabric[s].credit_out[CLASS_RSP];
        dat_out_credit[s] <= fabric[s].credit_out[CLASS_DAT];
      end
    end
  end

  // APB
  initial begin
    for (int s = 0; s < SOCKETS; s++) begin
      psel[s] = 0;
      penable[s] = 0;
      pwrite[s] = 0;
      paddr[s] = '0;
      pwdata[s] = '0;
      link_up[s] = '0;
    end
  end

  // Every access has exactly one wait state. The driver still waits for
  // PREADY, so a late one is reported and the access completes.
  localparam int ApbAccessCycles = 2;

  task automatic apb_access(input int s, input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int waited;
    psel[s] <= 1;
    penable[s] <= 0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    @(posedge clk);
    penable[s] <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "socket %0d: APB access to %h never completed", s, addr);
    end while (pready[s] !== 1'b1);
    if (waited != ApbAccessCycles)
      tb_error($sformatf(
               "socket %0d: APB %s of %h completed in access cycle %0d, expected %0d",
               s,
               write ? "write" : "read",
               addr,
               waited,
               ApbAccessCycles
               ));
    rdata = prdata[s];
    error = pslverr[s];
    psel[s] <= 0;
    penable[s] <= 0;
  endtask

  task automatic apb_write(input int s, input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    apb_access(s, 1, addr, wdata, rdata, error);
    if (error) tb_error($sformatf("socket %0d: PSLVERR on write to %h", s, addr));
  endtask

  task automatic apb_read(input int s, input logic [11:0] addr, output logic [31:0] rdata);
    logic error;
    apb_access(s, 0, addr, '0, rdata, error);
    if (error) tb_error($sformatf("socket %0d: PSLVERR on read of %h", s, addr));
  endtask

  function automatic logic [31:0] attr_value(int r);
    return {26'd0, 2'(tb_cfg::map[r].home), 3'd0, tb_cfg::map[r].valid};
  endfunction

  task automatic program_bridge(input int s);
    logic [31:0] value;
    apb_read(s, 12'h000, value);
    if (value !== ID_VALUE) tb_error($sformatf("socket %0d: ID reads %h, expected %h", s, value, ID_VALUE));
    apb_read(s, 12'h008, value);
    if (value !== BUILD_VALUE) tb_error($sformatf("socket %0d: BUILD reads %h, expected %h", s, value, BUILD_VALUE));
    for (int r = 0; r < ADDR_RANGES; r++) begin
      apb_write(s, 12'h100 + 12'(16 * r), 32'(tb_cfg::map[r].base));
      apb_write(s, 12'h104 + 12'(16 * r), 32'(tb_cfg::map[r].limit));
      apb_write(s, 12'h108 + 12'(16 * r), attr_value(r));
    end
    for (int r = 0; r < ADDR_RANGES; r++) begin
      apb_read(s, 12'h100 + 12'(16 * r), value);
      if (value !== 32'(tb_cfg::map[r].base))
        tb_error($sformatf("socket %0d: ADDR_BASE %0d reads %h, written %h", s, r, value, tb_cfg::map[r].base));
      apb_read(s, 12'h104 + 12'(16 * r), value);
      if (value !== 32'(tb_cfg::map[r].limit))
        tb_error($sformatf("socket %0d: ADDR_LIMIT %0d reads %h, written %h", s, r, value, tb_cfg::map[r].limit));
      apb_read(s, 12'h108 + 12'(16 * r), value);
      if (value !== attr_value(r)) tb_error($sformatf("socket %0d: ADDR_ATTR %0d reads %h", s, r, value));
    end
    apb_read(s, 12'h00C, value);
    if (value !== 32'(s)) tb_error($sformatf("socket %0d: SOCKET reads %h", s, value));
  endtask

  // ERROR LOG READOUT
  // ERR_STATUS bit c stands for err_code_e value c.
  task automatic show_error_log();
    logic [31:0] status, first, low, high, count, crc, state;
    for (int s = 0; s < SOCKETS; s++) begin
      apb_read(s, 12'h010, state);
      apb_read(s, 12'h040, status);
      apb_read(s, 12'h044, first);
      apb_read(s, 12'h048, low);
      apb_read(s, 12'h04C, high);
      apb_read(s, 12'h050, count);
      apb_read(s, 12'h054, crc);
      $display(
          "socket %0d: STATUS %h, ERR_STATUS %h, first valid %0d code %0d source %0d line %h, ERR_COUNT %0d, CRC_COUNT %0d",
          s, state, status, first[31], first[3:0], first[11:8], {high[9:0], low}, count, crc);
    end
  endtask

  `include "tb_quad_tests.svh"
  `include "tb_quad_ports.svh"
  `include "tb_quad_link_faults.svh"
endmodule
