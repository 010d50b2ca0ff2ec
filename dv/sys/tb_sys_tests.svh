// LINES
function automatic line_addr_t home_line(int home, int k);
  return tb_line_in_block(home * 256 + k / 16384, k % 16384);
endfunction

function automatic line_addr_t shared_line(int home, int k);
  return tb_line_in_block(32'h200 + home, k % 16384);
endfunction

// Lines with equal low bits share a filter set.
function automatic line_addr_t set_line(int home, int set, int k);
  return tb_line_in_block(home * 256, 0) + line_addr_t'(k) * FILTER_SETS + line_addr_t'(set);
endfunction

function automatic line_addr_t unmapped_line(int k);
  return tb_line_in_block(32'h300, k);
endfunction

function automatic void default_map();
  for (int r = 0; r < ADDR_RANGES; r++) tb_cfg::map[r] = '0;
  tb_cfg::map[0] = '{valid: 1'b1, home: 2'd0, base: 28'h000, limit: 28'h0FF};
  tb_cfg::map[1] = '{valid: 1'b1, home: 2'd1, base: 28'h100, limit: 28'h1FF};
  tb_cfg::map[2] = '{valid: 1'b1, home: 2'd0, base: 28'h200, limit: 28'h200};
  tb_cfg::map[3] = '{valid: 1'b1, home: 2'd1, base: 28'h201, limit: 28'h201};
endfunction

// RESET AND BRING-UP
int quantum = 0;  // 0 keeps the reset value of ROTATE_QUANTUM
bit checkers_off = 0;

bit read_at_release = 0;  // the next reset ends with an APB read of ID at each socket
int link_up_delay = -2;  // cycles with phy_link_up low after reset, -1 high through reset, -2 drawn at each reset

// The PHY drops the beats in flight at a reset. phy_link_up either stays high
// through the reset or rises at both ends in the same cycle, up to 8 cycles
// after it.
task automatic do_reset(input bit platform, input int cycles);
  int delay;
  delay = link_up_delay;
  if (delay == -2) delay = noise_next() % 4 == 0 ? -1 : noise_next() % 2 == 0 ? 0 : 1 + int'(noise_next() % 8);
  fabric_run = 0;
  rst_platform = platform;
  rst_n <= 0;
  u_phy01.down = 1;
  u_phy10.down = 1;
  // phy_link_up must not fall before the bridge sees the reset, or it would
  // be a fatal link error.
  for (int s = 0; s < SOCKETS; s++) begin
    fabric[s].reset();
    link_up[s] <= delay < 0;
  end
  if (platform) begin
    ref_model.reset_all();
    for (int s = 0; s < SOCKETS; s++) isolated[s] = 0;
  end
  repeat (cycles - 1) @(posedge clk);
  releasing <= 1;
  fabric_run = 1;
  if (read_at_release) for (int s = 0; s < SOCKETS; s++) release_read_setup(s, 12'h000);
  @(posedge clk);
  rst_n <= 1;
  releasing <= 0;
  if (read_at_release) for (int s = 0; s < SOCKETS; s++) release_read_access(s);
  read_at_release = 0;
  u_phy01.down = 0;
  u_phy10.down = 0;
  if (delay == 0) for (int s = 0; s < SOCKETS; s++) link_up[s] = 1;
  else if (delay > 0)
    fork
      begin
        repeat (delay) @(posedge clk);
        @(negedge clk);
        for (int s = 0; s < SOCKETS; s++) link_up[s] = 1;
      end
    join_none
endtask

// The filter clears its 2048 rows after reset and grants no link REQ credits
// before, so traffic waits well past the sweep.
task automatic bring_up();
  fork
    program_bridge(0, quantum);
    program_bridge(1, quantum);
  join
  repeat (2200) @(posedge clk);
  check_status();
endtask

// Filter sweep over, not isolated, link 0 up and not fatal.
task automatic check_status();
  logic [31:0] value;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h010, value);
    if (value[0] !== 1'b1 || value[1] !== 1'b0 || value[6:4] !== 3'b001 || value[10:8] !== 3'b000)
      tb_error($sformatf("socket %0d: STATUS reads %h after bring-up, expected filter_ready, link_up 001, not isolated or fatal",
                         s, value));
  end
endtask

// AGENT CONTROL
function automatic tb_cache_agent agent(int s, int a);
  return fabric[s].agent[a];
endfunction

function automatic void random_traffic(int s, int first, int count, line_addr_t pool[$], int issue_pm, int store_pm,
                                       int budget);
  for (int a = first; a < first + count; a++) begin
    agent(s, a).pool = pool;
    agent(s, a).issue_pm = issue_pm;
    agent(s, a).store_pm = store_pm;
    agent(s, a).budget = budget;
    agent(s, a).sequential = 0;
  end
endfunction

function automatic void stop_traffic();
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++) begin
      agent(s, a).budget = 0;
      agent(s, a).issue_pm = 0;
    end
endfunction

function automatic void script(int s, int a, bit store, line_addr_t line);
  tb_op_t op;
  op.store = store;
  op.line = line;
  agent(s, a).script.push_back(op);
endfunction

function automatic bit all_idle();
  for (int s = 0; s < SOCKETS; s++) begin
    if (!fabric[s].idle()) return 0;
    for (int a = 0; a < REQUESTERS; a++) if (agent(s, a).script.size() != 0 || agent(s, a).budget != 0) return 0;
  end
  return 1;
endfunction

// Tasks are inlined at every call, so the hang report with its register
// reads runs in a process of its own and wait_idle only hands it the phase.
bit hang_seen = 0;
string hang_what;
int hang_limit;

initial begin
  wait (hang_seen);
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++)
      if (!agent(s, a).idle() || agent(s, a).script.size() != 0 || agent(s, a).budget != 0)
        $display("agent %0d/%0d: %0d misses open, %0d writebacks, %0d script ops, budget %0d", s, a,
                 agent(s, a).miss.size(), agent(s, a).wb.size(), agent(s, a).script.size(), agent(s, a).budget);
  for (int s = 0; s < SOCKETS; s++) begin
    int phases[3];
    phases = '{0, 0, 0};
    foreach (fabric[s].home.ctx[tag]) begin
      phases[fabric[s].home.ctx[tag].phase]++;
      if (fabric[s].home.ctx[tag].phase == HOME_ACK)
        $display("home %0d: tag %0d line %h granted to node %0d, from the bridge %0d, started at %0d, waits for CompAck", s,
                 tag, fabric[s].home.ctx[tag].req.addr, fabric[s].home.ctx[tag].req.src,
                 fabric[s].home.ctx[tag].from_bridge, fabric[s].home.ctx[tag].started);
    end
    $display("socket %0d fabric: home %0d waiting, %0d snooping, %0d waiting for CompAck, %0d for writeback data, %0d WbGo to send; %0d snoops open; to the bridge %0d SNP, %0d RSP, %0d DAT queued with %0d, %0d, %0d credits",
             s, fabric[s].home.waiting.size(), phases[HOME_SNOOP], phases[HOME_ACK], phases[HOME_WB],
             fabric[s].home.goes.size(), fabric[s].combine.size(), fabric[s].snp_queue.size(), fabric[s].rsp_backlog(),
             fabric[s].dat_backlog(), fabric[s].snp_credit, fabric[s].rsp_credit, fabric[s].dat_credit);
  end
  show_link_summary();
  show_error_log();
  $fatal(1, "[%0d] %s: not idle after %0d cycles", tb_cfg::now, hang_what, hang_limit);
end

task automatic wait_idle(input int limit, input string what);
  int waited;
  waited = 0;
  while (!all_idle()) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      hang_what = what;
      hang_limit = limit;
      hang_seen = 1;
      forever @(posedge clk);
    end
  end
endtask

function automatic void expect_state(int s, int a, line_addr_t line, moesi_e state);
  if (agent(s, a).state_of(line) != state)
    tb_error($sformatf("agent %0d/%0d holds line %h in %s, expected %s", s, a, line,
                       tb_state_name(agent(s, a).state_of(line)), tb_state_name(state)));
endfunction

// END OF TEST
function automatic void show_link_summary();
  $display("link 0->1: %0d data, %0d control, %0d idle, %0d link flits (%0d replay requests), %0d replayed, %0d gaps, %0d LRSP_ERR_COMP, %0d corrupted by the PHY",
           u_mon01.flits[FLIT_DATA], u_mon01.flits[FLIT_CONTROL], u_mon01.flits[FLIT_IDLE], u_mon01.flits[FLIT_LINK],
           u_mon01.replay_requests, u_mon01.replayed, u_mon01.gaps, u_mon01.rsp_ops[LRSP_ERR_COMP],
           u_phy01.corrupted[0] + u_phy01.corrupted[1] + u_phy01.corrupted[2] + u_phy01.corrupted[3]);
  $display("link 1->0: %0d data, %0d control, %0d idle, %0d link flits (%0d replay requests), %0d replayed, %0d gaps, %0d LRSP_ERR_COMP, %0d corrupted by the PHY",
           u_mon10.flits[FLIT_DATA], u_mon10.flits[FLIT_CONTROL], u_mon10.flits[FLIT_IDLE], u_mon10.flits[FLIT_LINK],
           u_mon10.replay_requests, u_mon10.replayed, u_mon10.gaps, u_mon10.rsp_ops[LRSP_ERR_COMP],
           u_phy10.corrupted[0] + u_phy10.corrupted[1] + u_phy10.corrupted[2] + u_phy10.corrupted[3]);
  $display("PHY: %0d cycles active, %0d in standby, %0d in sleep", phy_state_cycles[PM_ACTIVE],
           phy_state_cycles[PM_STANDBY], phy_state_cycles[PM_SLEEP]);
endfunction

localparam int LinkCredits[VCS] = '{64, 32, 64, 64};

function automatic void check_link_credits(string name, longint sent[VCS], longint returned[VCS]);
  for (int v = 0; v < VCS; v++)
    if (returned[v] != LinkCredits[v] + sent[v])
      tb_error($sformatf("%s: VC %0d sent %0d messages, peer returned %0d credits, expected %0d", name, v, sent[v],
                         returned[v], LinkCredits[v] + sent[v]));
endfunction

task automatic finish_test(input int drain_limit);
  socket_t home;
  longint total;
  stop_traffic();
  wait_idle(drain_limit, "drain");
  repeat (400) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();
  check_link_credits("link 0->1", u_mon01.sent_vc, u_mon10.returned_vc);
  check_link_credits("link 1->0", u_mon10.sent_vc, u_mon01.returned_vc);
  foreach (ref_model.value[line]) begin
    if (!tb_decode(line, home) || ref_model.dirty_somewhere(line)) continue;
    if (fabric[int'(home)].home.read_memory(line) !== ref_model.value[line])
      tb_error($sformatf("line %h: memory at socket %0d differs from the last written value", line, home));
  end
  for (int s = 0; s < SOCKETS; s++) begin
    total = 0;
    for (int a = 0; a < REQUESTERS; a++) total += agent(s, a).misses_done;
    $display("socket %0d: %0d misses, home %0d reads %0d writebacks %0d cancels, bridge %0d requests %0d snoops", s,
             total, fabric[s].home.reads_done, fabric[s].home.wbs_done, fabric[s].home.cancels,
             fabric[s].bridge_requests, fabric[s].bridge_snoops);
  end
  show_link_summary();
  for (int s = 0; s < SOCKETS; s++)
    $display("socket %0d receive lanes: %0d noise beats, %0d resets with a beat in the first cycle after, %0d with phy_link_up high in it",
             s, noise_beats[s], first_cycle_beats[s], link_up_first_cycle[s]);
  show_error_log();
  g_bound[0].u_bound.report();
  g_bound[1].u_bound.report();
  $display("reference model: %0d reads checked, %0d state checks", ref_model.reads_checked, ref_model.state_checks);
  if (ref_model.reads_checked == 0) tb_error("no read was checked");

  // req_txn of the bridge's own snoops
  for (int s = 0; s < SOCKETS; s++) begin
    $display("socket %0d: %0d of %0d bridge snoops carried a nonzero req_txn", s, fabric[s].snoop_txn_deviations,
             fabric[s].bridge_snoops);
    if (fabric[s].snoop_txn_deviations != 0)
      tb_error($sformatf("socket %0d: bridge snoop req_txn check failed %0d times", s, fabric[s].snoop_txn_deviations));
  end
  $display("%0d cycles with the fabric running", tb_cfg::now);
  if (tb_cfg::errors != 0) $fatal(1, "%0d testbench errors", tb_cfg::errors);
  if (checkers_off) $fatal(1, "no verdict, the RTL checkers were switched off");
  $display("TEST PASSED");
  $finish;
endtask

`include "tb_sys_scenarios.svh"
`include "tb_sys_poison.svh"
