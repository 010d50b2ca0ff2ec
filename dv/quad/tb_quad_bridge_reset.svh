// BRIDGE-ONLY RESET
// One bridge is reset alone in the middle of traffic, while the other three
// keep running. Its three links go down at both ends, so each peer drains what
// waits on the reset socket and stays drained until the next platform reset.
`include "tb_bridge_reset.svh"

// FIRST CYCLES AFTER A BRIDGE RESET
// Counted from 1 for the first cycle whose closing edge sees the bridge's own
// rst_n high, for each socket.
int since_reset[SOCKETS];
int first_apb[SOCKETS];
int first_credit[SOCKETS];
int first_beats[SOCKETS];  // receive beats in cycle 1
int first_req_credit[SOCKETS][REQUESTERS];
int first_request[SOCKETS][REQUESTERS];

always @(posedge clk)
  for (int s = 0; s < SOCKETS; s++) begin
    if (bridge_rst_n[s] !== 1'b1) begin
      since_reset[s] = 0;
      first_apb[s] = 0;
      first_credit[s] = 0;
      first_beats[s] = 0;
      for (int a = 0; a < REQUESTERS; a++) begin
        first_req_credit[s][a] = 0;
        first_request[s][a] = 0;
      end
    end else begin
      fab_req_t req;
      req = fab_req_t'(req_in[s]);
      since_reset[s]++;
      if (since_reset[s] == 1) for (int l = 0; l < LINKS; l++) if (rx_valid[s][l] === 1'b1) first_beats[s]++;
      if (first_apb[s] == 0 && psel[s] === 1'b1 && penable[s] === 1'b1) first_apb[s] = since_reset[s];
      if (first_credit[s] == 0 && (req_out_credit[s] === 1'b1 || wb_out_credit[s] === 1'b1 ||
          snp_out_credit[s] === 1'b1 || rsp_out_credit[s] === 1'b1 || dat_out_credit[s] === 1'b1))
        first_credit[s] = since_reset[s];
      for (int a = 0; a < REQUESTERS; a++)
        if (first_req_credit[s][a] == 0 && req_in_credit[s][a] === 1'b1) first_req_credit[s][a] = since_reset[s];
      if (req_in_valid[s] === 1'b1 && int'(req.src) < REQUESTERS && first_request[s][req.src] == 0)
        first_request[s][req.src] = since_reset[s];
    end
  end

// APB READ ACROSS THE RELEASE
// The setup phase is driven in the last reset cycle and the access phase in
// cycle 1, which the bridge must complete in cycle 2.
logic [31:0] release_data[SOCKETS];
bit release_done[SOCKETS];

function automatic void release_read_setup(input int s, input logic [11:0] addr);
  release_done[s] = 0;
  psel[s] = 1;
  penable[s] = 0;
  pwrite[s] = 0;
  paddr[s] = addr;
endfunction

task automatic release_read_access(input int s);
  penable[s] = 1;
  fork
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > 1000) $fatal(1, "socket %0d: APB access across the reset release never completed", s);
      end while (pready[s] !== 1'b1);
      if (waited != ApbAccessCycles)
        tb_error($sformatf("socket %0d: APB read across the reset release completed in access cycle %0d, expected %0d", s,
                           waited, ApbAccessCycles));
      if (pslverr[s] === 1'b1) tb_error($sformatf("socket %0d: PSLVERR on the read across the reset release", s));
      release_data[s] = prdata[s];
      psel[s] <= 0;
      penable[s] <= 0;
      release_done[s] = 1;
    end
  join_none
endtask

// A requester given (requester >= 0) had a request queued at the release.
function automatic void check_first_cycles(int s, int requester);
  $display("[%0d] socket %0d after its bridge-only reset: APB access phase in cycle %0d, first fabric credit in cycle %0d, %0d receive beats in cycle 1",
           tb_cfg::now, s, first_apb[s], first_credit[s], first_beats[s]);
  if (first_apb[s] != 1) tb_error($sformatf("socket %0d: no APB access phase in the first cycle after its bridge-only reset", s));
  if (first_credit[s] != 1)
    tb_error($sformatf("socket %0d: no fabric credit pulse in the first cycle after its bridge-only reset", s));
  if (first_beats[s] == 0)
    tb_error($sformatf("socket %0d: no receive beat in the first cycle after its bridge-only reset, precondition not reached", s));
  if (requester < 0) return;
  $display("[%0d] socket %0d: first REQ credit of requester %0d in cycle %0d, its first request in cycle %0d", tb_cfg::now, s,
           requester, first_req_credit[s][requester], first_request[s][requester]);
  if (first_req_credit[s][requester] == 0 || first_request[s][requester] != first_req_credit[s][requester] + 1)
    tb_error($sformatf("socket %0d: requester %0d did not send in the cycle after its first credit after the bridge-only reset", s,
                       requester));
endfunction

// SPLIT TRAFFIC
// Agents 0 to 7 of each socket load and store lines of their own socket, and
// agents 8 to 15 only load lines of the other three, so no dirty line crosses
// a link and a lost link loses no written data.
function automatic void split_traffic(int issue_pm, int budget);
  line_addr_t own[$];
  line_addr_t others[$];
  for (int s = 0; s < SOCKETS; s++) begin
    own.delete();
    others.delete();
    for (int k = 0; k < 24; k++) own.push_back(shared_line(s, k));
    for (int h = 0; h < SOCKETS; h++) if (h != s) for (int k = 0; k < 16; k++) others.push_back(shared_line(h, k));
    random_traffic(s, 0, 8, own, issue_pm, 300, budget);
    random_traffic(s, 8, 8, others, issue_pm, 0, budget);
  end
endfunction

// RESET OF ONE BRIDGE
// The links of socket r fall at both ends with the reset. In the last reset
// cycle the fabric starts its credits, an APB read has its setup phase and
// every receive lane of r carries a beat. In half the runs the PHYs have
// trained again by then, so the isolated bridge also sees phy_link_up high,
// and +link_up_at_release=0 or 1 fixes the choice.
task automatic reset_bridge_alone(input int r, input int cycles);
  int held;
  int peer;
  bit up_at_release;
  @(negedge clk);
  bridge_reset[r] = 1;
  isolated[r] = 1;
  for (int l = 0; l < LINKS; l++) begin
    peer = peer_of(r, l);
    link_up[r][l] = 1'b0;
    link_up[peer][link_to(peer, r)] = 1'b0;
    fall_cycle[peer][link_to(peer, r)] = tb_cfg::now;
    ref_model.lose_link(r, peer);
  end
  held = 0;
  while (end_bridge_transactions(r) || held < cycles) begin
    @(negedge clk);
    held++;
    if (held == 1) link_quiet[r] = 1;
    if (held > 5000)
      $fatal(1, "[%0d] socket %0d: transactions with the bridge still open after %0d reset cycles", tb_cfg::now, r, held);
  end
  void'(end_bridge_transactions(r));

  for (int c = 0; c < CLASSES; c++) fabric[r].egress_hold[c] = 0;
  release_read_setup(r, 12'h010);
  noise_burst[r] = 1;
  if (!$value$plusargs("link_up_at_release=%d", up_at_release)) up_at_release = tb_rng::chance(500);
  @(negedge clk);
  if (up_at_release)
    for (int l = 0; l < LINKS; l++) begin
      peer = peer_of(r, l);
      link_up[r][l] = 1'b1;
      link_up[peer][link_to(peer, r)] = 1'b1;
    end
  bridge_reset[r] = 0;
  release_read_access(r);
  $display("[%0d] socket %0d: bridge held in reset alone for %0d cycles, phy_link_up %b at the release", tb_cfg::now, r,
           held + 1, link_up[r]);
  fork
    begin
      @(posedge clk);
      #0;
      noise_burst[r] = 0;
    end
  join_none
endtask

task automatic test_reset_bridge_alone(input int cycles);
  logic [31:0] status;
  logic [31:0] errors;
  logic [31:0] first;
  logic [31:0] count;
  int r;  // the socket whose bridge is reset
  int o;  // a socket that keeps running
  int probe[4];  // agents of the accesses after the reset
  longint probe_errors[4];
  longint probe_done[4];
  bit probe_waited;
  bit requests_queued;
  if (!$value$plusargs("reset_socket=%d", r)) r = tb_rng::below(SOCKETS);
  o = remote(r, 1 + tb_rng::below(LINKS));
  if (fabric[0].stall_pm != 0) tb_error("reset_bridge_alone: backpressure delays the first credits, run it without");
  if (phy_noise == 0) tb_error("reset_bridge_alone: needs the receive noise, run it without +phy_noise=0");
  $display("reset_bridge_alone: socket %0d reset alone, socket %0d probed", r, o);
  probe_waited = 0;
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  stop_traffic();
  reset_bridge_alone(r, 20);

  // Requests queued before the reset share the first credits with the probe.
  requests_queued = 0;
  for (int a = 0; a < REQUESTERS; a++) if (fabric[r].req_queue[a].size() != 0) requests_queued = 1;

  // first cycles after the reset
  // Probes 0 to 2 are agents of r reading a line of o, and reading and
  // storing lines of r. Probe 3 is an agent of o reading a line of r. Agents
  // with a request still open are passed over.
  for (int k = 0; k < 4; k++) begin
    int s;
    int waited;
    s = k < 3 ? r : o;
    waited = 0;
    do begin
      probe[k] = k == 1 || k == 2 ? probe[k-1] + 1 : 0;
      while (probe[k] < REQUESTERS && (agent(s, probe[k]).miss.size() != 0 || agent(s, probe[k]).wb.size() != 0))
        probe[k]++;
      if (probe[k] == REQUESTERS) begin
        @(posedge clk);
        if (k == 0) probe_waited = 1;
      end
      if (++waited > 5000) $fatal(1, "socket %0d: no idle agent after the bridge-only reset", s);
    end while (probe[k] == REQUESTERS);
    probe_errors[k] = agent(s, probe[k]).error_done;
    probe_done[k] = agent(s, probe[k]).misses_done;
    script(s, probe[k], k == 2, shared_line(k == 0 ? o : r, 100 + k));
  end
  wait (release_done[r]);
  status = release_data[r];
  if (status[1] !== 1'b1)
    tb_error($sformatf("socket %0d: STATUS %h in the first cycle after a bridge-only reset, expected isolated", r, status));
  if (status[6:4] !== link_up[r])
    tb_error($sformatf("socket %0d: STATUS %h in the first cycle after a bridge-only reset, link_up field is not phy_link_up %b", r,
                       status, link_up[r]));
  if (status[10:8] !== 3'b000)
    tb_error($sformatf("socket %0d: STATUS %h in the first cycle after a bridge-only reset, a link is fatal", r, status));
  run_script("accesses while isolated");
  check_first_cycles(r, probe_waited || requests_queued ? -1 : probe[0]);
  for (int k = 0; k < 4; k++)
    if (agent(k < 3 ? r : o, probe[k]).error_done != probe_errors[k] + 1 ||
        agent(k < 3 ? r : o, probe[k]).misses_done != probe_done[k])
      tb_error($sformatf("agent %0d/%0d: access %0d after the bridge-only reset did not end with an error", k < 3 ? r : o,
                         probe[k], k));

  // error log of the isolated bridge and of its peers
  apb_read(r, 12'h040, errors);
  if ((errors & 32'h0F0) !== 32'h080)
    tb_error($sformatf("socket %0d: ERR_STATUS %h after a bridge-only reset, expected ERR_ISOLATED alone of the codes 4 to 7", r,
                       errors));
  apb_read(r, 12'h044, first);
  if (first[31] !== 1'b1 || first[3:0] !== ERR_ISOLATED || first[11:8] !== 4'd8)
    tb_error($sformatf("socket %0d: ERR_FIRST %h, expected ERR_ISOLATED from the power manager", r, first));
  if (irq[r] !== 1'b1) tb_error($sformatf("socket %0d: irq low while isolated", r));
  for (int l = 0; l < LINKS; l++) begin
    int peer;
    peer = peer_of(r, l);
    apb_read(peer, 12'h010, status);
    apb_read(peer, 12'h040, errors);
    if (status[1] !== 1'b0 || status[10:8] !== 3'(1 << link_to(peer, r)) || errors[ERR_LINK_DOWN] !== 1'b1 ||
        irq[peer] !== 1'b1)
      tb_error($sformatf("socket %0d: STATUS %h ERR_STATUS %h irq %b after the reset of socket %0d, expected link %0d alone fatal and ERR_LINK_DOWN",
                         peer, status, errors, irq[peer], r, link_to(peer, r)));
  end

  // The PHYs train again, and the transmitters at both ends must stay off.
  // The running sockets store to their own lines that r may still hold,
  // which the lost-link rule allows. phy_link_up changes at the falling edge,
  // as a PHY output would, to avoid a race with the flops that sample it.
  @(negedge clk);
  for (int l = 0; l < LINKS; l++) begin
    int peer;
    peer = peer_of(r, l);
    link_up[r][l] = 1'b1;
    link_up[peer][link_to(peer, r)] = 1'b1;
  end
  split_traffic(100, 30);
  wait_idle(tb_cfg::drain_limit, "traffic while isolated");
  repeat (400) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();
  apb_read(r, 12'h010, status);
  if (status[1] !== 1'b1 || status[6:4] !== 3'b111 || status[10:8] !== 3'b000)
    tb_error($sformatf("socket %0d: STATUS %h after traffic while isolated, expected isolated, link_up 111 and no link fatal", r,
                       status));
  apb_read(r, 12'h054, count);
  if (count !== 32'd0) tb_error($sformatf("socket %0d: CRC_COUNT %0d while isolated, its receivers must ignore every beat", r, count));
  show_error_log();
  $display("reset_bridge_alone: %0d reads of stale copies unchecked, %0d reads given the memory value", ref_model.stale_reads,
           ref_model.relaxed_reads);

  // platform reset
  for (int s = 0; s < SOCKETS; s++) begin
    link_quiet[s] = 0;
    isolated[s] = 0;
    for (int l = 0; l < LINKS; l++) fall_cycle[s][l] = -1;
  end
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  fork
    do_reset(1, 20);
    apb_read_at_reset_end(r, 20, status);
  join
  if (status[1] !== 1'b0)
    tb_error($sformatf("socket %0d: STATUS %h in the first cycles after a platform reset, expected not isolated", r, status));
  bring_up();
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "traffic after the platform reset");
endtask
