// BRIDGE-ONLY RESET
// One bridge is reset alone in the middle of traffic while the other three
// sockets keep running. Its three links fall at both ends, the peers drain
// them as fatal, and the bridge comes up isolated with noise on its receive
// lanes until the next platform reset.
`include "tb_bridge_reset.svh"

// APB READ ACROSS A RESET RELEASE
// The setup phase is driven in the last reset cycle and the access phase in
// the first cycle after it, which the bridge must complete in the second.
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

// FIRST CYCLES AFTER A BRIDGE RESET
// Cycle of the first APB access phase, fabric credit pulse, and REQ credit
// and request of each requester, counted from 1 for the first cycle after
// the release of each bridge's reset.
int since_reset[SOCKETS];
int first_apb[SOCKETS];
int first_credit[SOCKETS];
int first_req_credit[SOCKETS][REQUESTERS];
int first_request[SOCKETS][REQUESTERS];

always @(posedge clk)
  for (int s = 0; s < SOCKETS; s++) begin
    if (bridge_rst_n[s] !== 1'b1) begin
      since_reset[s] = 0;
      first_apb[s] = 0;
      first_credit[s] = 0;
      for (int a = 0; a < REQUESTERS; a++) begin
        first_req_credit[s][a] = 0;
        first_request[s][a] = 0;
      end
    end else begin
      fab_req_t req;
      req = fab_req_t'(req_in[s]);
      since_reset[s]++;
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

// A requester given (requester >= 0) had a request queued at the release.
function automatic void check_first_cycles(int s, string what, int requester);
  $display("[%0d] socket %0d after %s: APB access phase in cycle %0d, first fabric credit in cycle %0d", tb_cfg::now, s,
           what, first_apb[s], first_credit[s]);
  if (first_apb[s] != 1) tb_error($sformatf("socket %0d: no APB access phase in the first cycle after %s", s, what));
  if (first_credit[s] != 1) tb_error($sformatf("socket %0d: no fabric credit pulse in the first cycle after %s", s, what));
  if (requester < 0) return;
  $display("[%0d] socket %0d after %s: first REQ credit of requester %0d in cycle %0d, its first request in cycle %0d",
           tb_cfg::now, s, what, requester, first_req_credit[s][requester], first_request[s][requester]);
  if (first_req_credit[s][requester] == 0 || first_request[s][requester] != first_req_credit[s][requester] + 1)
    tb_error($sformatf("socket %0d: requester %0d did not send in the cycle after its first credit after %s", s, requester,
                       what));
endfunction

task automatic expect_reg(input int s, input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                          input string name);
  logic [31:0] data;
  apb_read(s, addr, data);
  if ((data & mask) !== (value & mask))
    tb_error($sformatf("socket %0d: %s (%h) reads %h, expected %h under mask %h", s, name, addr, data, value, mask));
endtask

// FATAL LINKS STAY OFF
// A peer's link to an isolated bridge was drained as fatal and must never
// send again, even once the PHY has trained. The fall cycle itself is exempt.
bit fatal_quiet[SOCKETS] = '{default: 0};  // peers' links toward this socket

always @(posedge clk)
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++) begin
      int peer;
      peer = peer_of(s, l);
      if (fatal_quiet[peer] && bridge_rst_n[s] === 1'b1 && tx_valid[s][l] === 1'b1)
        tb_error($sformatf("socket %0d: phy_tx_valid on link %0d toward isolated socket %0d", s, l, peer));
    end

function automatic void set_links_of(int s, bit up);
  int peer;
  for (int l = 0; l < LINKS; l++) begin
    peer = peer_of(s, l);
    link_up[s][l] = up;
    link_up[peer][link_to(peer, s)] = up;
  end
endfunction

// Agents 0 to 7 of each socket load and store lines of their own socket,
// agents 8 to 15 only load lines of the three others, so no dirty line
// crosses a link and a lost link loses no written data.
function automatic void split_traffic(int issue_pm, int budget);
  line_addr_t own[SOCKETS][$];
  line_addr_t others[SOCKETS][$];
  for (int s = 0; s < SOCKETS; s++)
    for (int h = 0; h < SOCKETS; h++)
      for (int k = 0; k < 24; k++)
        if (h == s) own[s].push_back(shared_line(h, k));
        else others[s].push_back(shared_line(h, k));
  for (int s = 0; s < SOCKETS; s++) begin
    random_traffic(s, 0, 8, own[s], issue_pm, 300, budget);
    random_traffic(s, 8, 8, others[s], issue_pm, 0, budget);
  end
endfunction

task automatic reset_bridge_alone(input int s, input int cycles);
  int held;
  longint first_beats;
  @(negedge clk);
  bridge_reset[s] = 1;
  isolated[s] = 1;
  set_links_of(s, 0);
  held = 0;
  while (end_bridge_transactions(s) || held < cycles) begin
    @(negedge clk);
    held++;

    // A flit may still leave in the cycle in which the fall is seen.
    if (held == 1) begin
      link_quiet[s] = 1;
      fatal_quiet[s] = 1;
    end
    if (held > 5000)
      $fatal(1, "[%0d] socket %0d: transactions with the bridge still open after %0d reset cycles", tb_cfg::now, s, held);
  end
  void'(end_bridge_transactions(s));

  // The fabric pulses its first credits and an APB read starts its setup
  // phase in the last reset cycle, so both reach the bridge in the first
  // cycle after it. In half the runs the PHY has trained again by then, so
  // the isolated bridge also sees phy_link_up high.
  for (int c = 0; c < CLASSES; c++) fabric[s].egress_hold[c] = 0;
  release_read_setup(s, 12'h010);
  if (noise_next() % 2 == 0) set_links_of(s, 1);
  @(negedge clk);
  first_beats = first_cycle_beats[s];
  bridge_reset[s] = 0;
  release_read_access(s);
  $display("[%0d] socket %0d: bridge held in reset alone for %0d cycles", tb_cfg::now, s, held + 1);
  fork
    begin
      @(posedge clk);
      #0;
      $display("[%0d] socket %0d: phy_link_up %b and %0d beats in the first cycle after the bridge-only reset", tb_cfg::now,
               s, link_up[s], first_cycle_beats[s] - first_beats);
      if (first_cycle_beats[s] == first_beats)
        tb_error($sformatf("socket %0d: no beat in the first cycle after its bridge-only reset", s));
    end
  join_none
endtask

// Accesses 0 to 2 are made at the reset socket, a read of a remote line, a
// read and a store of lines homed there. Accesses 3 to 5 read a line homed at
// the reset socket from each peer. Every one must end with an error.
localparam int Probes = 3 + LINKS;

task automatic test_reset_bridge_alone(input int r, input int cycles);
  logic [31:0] status;
  logic [31:0] errors;
  logic [31:0] first;
  int probe_socket[Probes];
  int probe[Probes];  // agents of the accesses after the reset
  longint probe_errors[Probes];
  longint probe_done[Probes];
  bit probe_waited;
  bit requests_queued;
  probe_waited = 0;
  for (int k = 0; k < Probes; k++) probe_socket[k] = k < 3 ? r : peer_of(r, k - 3);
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
  // Requests queued before the reset still go out, so the checks use agents
  // with nothing open, waiting for one where needed.
  for (int k = 0; k < Probes; k++) begin
    int s;
    int waited;
    s = probe_socket[k];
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
    script(s, probe[k], k == 2, shared_line(k == 0 ? peer_of(r, 0) : r, 100 + k));
  end
  wait (release_done[r]);
  status = release_data[r];
  if (status[1] !== 1'b1)
    tb_error($sformatf("socket %0d: STATUS %h in the first cycle after a bridge-only reset, expected isolated", r, status));
  if (status[6:4] !== link_up[r])
    tb_error($sformatf("socket %0d: STATUS %h in the first cycle after a bridge-only reset, link_up field is not phy_link_up %b", r,
                       status, link_up[r]));
  run_script("accesses while isolated");
  check_first_cycles(r, "the bridge-only reset", probe_waited || requests_queued ? -1 : probe[0]);
  for (int k = 0; k < Probes; k++)
    if (agent(probe_socket[k], probe[k]).error_done != probe_errors[k] + 1 ||
        agent(probe_socket[k], probe[k]).misses_done != probe_done[k])
      tb_error($sformatf("agent %0d/%0d: access %0d after the bridge-only reset did not end with an error", probe_socket[k],
                         probe[k], k));
  expect_reg(r, 12'h040, 32'h0F0, 32'h080, "ERR_STATUS after a bridge-only reset");
  apb_read(r, 12'h044, first);
  if (first[31] !== 1'b1 || first[3:0] !== ERR_ISOLATED)
    tb_error($sformatf("socket %0d: ERR_FIRST %h, expected ERR_ISOLATED", r, first));
  if (irq[r] !== 1'b1) tb_error($sformatf("socket %0d: irq low while isolated", r));
  for (int l = 0; l < LINKS; l++) begin
    int o;
    o = peer_of(r, l);
    apb_read(o, 12'h010, status);
    apb_read(o, 12'h040, errors);
    if (status[10:8] !== 3'(1 << link_to(o, r)) || errors[ERR_LINK_DOWN] !== 1'b1 || irq[o] !== 1'b1)
      tb_error($sformatf("socket %0d: STATUS %h ERR_STATUS %h irq %b after the reset of socket %0d, expected link %0d fatal and ERR_LINK_DOWN",
                         o, status, errors, irq[o], r, link_to(o, r)));
  end

  // The PHY trains again, and the transmitters at both ends must stay off.
  // The running sockets store to their own lines that the isolated socket
  // may still hold, which the lost-link rule allows.
  @(negedge clk);
  set_links_of(r, 1);
  split_traffic(100, 30);
  wait_idle(tb_cfg::drain_limit, "traffic while isolated");
  repeat (400) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();
  show_error_log();
  $display("reset_bridge_alone: %0d reads of stale copies unchecked, %0d reads given the memory value", ref_model.stale_reads,
           ref_model.relaxed_reads);

  // platform reset
  link_quiet[r] = 0;
  fatal_quiet[r] = 0;
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  do_reset(1, 20);
  bring_up();
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "traffic after the platform reset");
endtask
