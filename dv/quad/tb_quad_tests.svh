// LINES
// Range h (blocks 256h to 256h + 255) and range 4 + h (block 0xF00 + h) are
// homed at socket h, and block 0xE00 is unmapped.
function automatic line_addr_t home_line(int home, int k);
  return tb_line_in_block(home * 256 + k / 16384, k % 16384);
endfunction

function automatic line_addr_t shared_line(int home, int k);
  return tb_line_in_block(32'hF00 + home, k % 16384);
endfunction

// Lines with equal low bits share a filter set.
function automatic line_addr_t set_line(int home, int set, int k);
  return tb_line_in_block(home * 256, 0) + line_addr_t'(k) * FILTER_SETS + line_addr_t'(set);
endfunction

function automatic line_addr_t unmapped_line(int k);
  return tb_line_in_block(32'hE00, k);
endfunction

function automatic void quad_map();
  for (int h = 0; h < SOCKETS; h++) begin
    tb_cfg::map[h] = '{valid: 1'b1, home: 2'(h), base: 28'(h * 256), limit: 28'(h * 256 + 255)};
    tb_cfg::map[SOCKETS+h] = '{valid: 1'b1, home: 2'(h), base: 28'(32'hF00 + h), limit: 28'(32'hF00 + h)};
  end
endfunction

// RESET AND BRING-UP
// The reset and the fall of phy_link_up are driven with nonblocking
// assignments, so that every process at this clock edge still sees the link
// up and out of reset, and the next edge sees both changes together. A
// monitor that saw the fall first would report a lost link on every link.
task automatic do_reset(input bit platform, input int cycles);
  fabric_run = 0;
  rst_platform <= platform;
  rst_n <= 0;
  for (int s = 0; s < SOCKETS; s++) begin
    fabric[s].reset();
    for (int l = 0; l < LINKS; l++) late_up[s][l] = 0;
    link_up[s] <= link_up_mode == 1 && platform ? '1 : '0;
  end
  if (platform) begin
    ref_model.reset_all();
    for (int s = 0; s < SOCKETS; s++) isolated[s] = 0;
  end
  repeat (cycles) @(posedge clk);
  rst_n <= 1;
  fabric_run = 1;

  // phy_link_up is seen with the first rst_n high
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++)
      if (link_up_mode == 2 && s > peer_of(s, l)) late_up[s][l] = 1;
      else link_up[s][l] <= 1'b1;
endtask

// The filter clears its 2048 rows after reset and grants no link REQ credits
// before, so traffic waits past the sweep.
task automatic bring_up();
  fork
    program_bridge(0);
    program_bridge(1);
    program_bridge(2);
    program_bridge(3);
  join
  repeat (2200) @(posedge clk);
  check_status();
endtask

// Filter sweep over, not isolated, all three links up and none fatal.
task automatic check_status();
  logic [31:0] value;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h010, value);
    if (value[0] !== 1'b1 || value[1] !== 1'b0 || value[6:4] !== 3'b111 || value[10:8] !== 3'b000)
      tb_error($sformatf("socket %0d: STATUS reads %h after bring-up, expected filter_ready, link_up 111, not isolated or fatal",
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

// The hang report with its register reads runs in a process of its own, and
// wait_idle only hands it the phase.
bit hang_seen = 0;
string hang_what;
int hang_limit;

initial begin
  tb_cache_agent stuck;
  wait (hang_seen);
  for (int s = 0; s < SOCKETS; s++)
    $display("socket %0d: home %0d waiting, %0d active, %0d WbGo queued, %0d snoops open, queues to the bridge SNP %0d RSP %0d DAT %0d",
             s, fabric[s].home.waiting.size(), fabric[s].home.ctx.size(), fabric[s].home.goes.size(), fabric[s].combine.size(),
             fabric[s].snp_queue.size(), fabric[s].rsp_backlog(), fabric[s].dat_backlog());
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++) begin
      stuck = agent(s, a);
      if (!stuck.idle() || stuck.script.size() != 0 || stuck.budget != 0) begin
        $display("agent %0d/%0d: %0d misses open, %0d writebacks, %0d script ops, budget %0d", s, a, stuck.miss.size(),
                 stuck.wb.size(), stuck.script.size(), stuck.budget);
        foreach (stuck.miss[txn]) tb_fabric::dump_line(stuck.miss[txn].line);
      end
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

task automatic run_script(input string what);
  wait_idle(tb_cfg::drain_limit, what);
endtask

function automatic void expect_state(int s, int a, line_addr_t line, moesi_e state);
  if (agent(s, a).state_of(line) != state)
    tb_error($sformatf("agent %0d/%0d holds line %h in %s, expected %s", s, a, line,
                       tb_state_name(agent(s, a).state_of(line)), tb_state_name(state)));
endfunction

// Socket-level state from the reference model.
function automatic void expect_socket(int s, line_addr_t line, moesi_e state);
  if (ref_model.socket_state(line, s) != state)
    tb_error($sformatf("socket %0d holds line %h in %s, expected %s", s, line,
                       tb_state_name(ref_model.socket_state(line, s)), tb_state_name(state)));
endfunction

function automatic int bridge_snoops(int s, line_addr_t line);
  return fabric[s].bridge_snoops_of(line);
endfunction

// END OF TEST
function automatic void show_link_summary();
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++)
      $display("link %0d->%0d: %0d data, %0d control, %0d idle, %0d link flits (%0d replay requests), %0d replayed, %0d gaps, %0d LRSP_ERR_COMP, %0d back-invalidations, %0d corrupted by the PHY",
               s, peer_of(s, l), link_flits[s][l][FLIT_DATA], link_flits[s][l][FLIT_CONTROL], link_flits[s][l][FLIT_IDLE],
               link_flits[s][l][FLIT_LINK], link_replay_requests[s][l], link_replayed[s][l], link_gaps[s][l],
               link_err_comps[s][l], link_back_invalidations[s][l], link_corrupted[s][l]);
  for (int p = 0; p < PAIRS; p++)
    $display("PHY %0d-%0d: %0d cycles active, %0d in standby, %0d in sleep", pair_low(p), pair_high(p),
             phy_state_cycles[p][PM_ACTIVE], phy_state_cycles[p][PM_STANDBY], phy_state_cycles[p][PM_SLEEP]);
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++)
      $display("link %0d->%0d: link flits REPLAY_REQ %0d, PM_REQ %0d, PM_ACK %0d, PM_NAK %0d, PM_WAKE %0d", s, peer_of(s, l),
               link_ctl[s][l][LCTL_REPLAY_REQ], link_ctl[s][l][LCTL_PM_REQ], link_ctl[s][l][LCTL_PM_ACK],
               link_ctl[s][l][LCTL_PM_NAK], link_ctl[s][l][LCTL_PM_WAKE]);
endfunction

localparam int LinkCredits[VCS] = '{21, 10, 64, 64};

// Every credit a direction used must have come back from the peer.
function automatic void check_link_credits();
  int peer;
  int back;
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++) begin
      peer = peer_of(s, l);
      back = link_to(peer, s);
      for (int v = 0; v < VCS; v++)
        if (link_returned[peer][back][v] != LinkCredits[v] + link_sent[s][l][v])
          tb_error($sformatf("link %0d->%0d: VC %0d sent %0d messages, peer returned %0d credits, expected %0d", s, peer,
                             v, link_sent[s][l][v], link_returned[peer][back][v], LinkCredits[v] + link_sent[s][l][v]));
    end
endfunction

// Credits that socket s may still use on link l.
function automatic longint link_credits_left(int s, int l, int vc);
  int peer;
  peer = peer_of(s, l);
  return link_returned[peer][link_to(peer, s)][vc] - link_sent[s][l][vc];
endfunction

bit checkers_off = 0;
bit errors_expected = 0;  // LRSP_ERR_COMP allowed on the links

task automatic finish_test(input int drain_limit);
  socket_t home;
  longint total;
  longint latency_max;
  stop_traffic();
  wait_idle(drain_limit, "drain");
  repeat (400) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();
  check_link_credits();
  foreach (ref_model.value[line]) begin
    if (!tb_decode(line, home) || !ref_model.memory_known(line)) continue;
    if (fabric[int'(home)].home.read_memory(line) !== ref_model.value[line])
      tb_error($sformatf("line %h: memory at socket %0d differs from the last written value", line, home));
  end
  for (int s = 0; s < SOCKETS; s++) begin
    total = 0;
    latency_max = 0;
    for (int a = 0; a < REQUESTERS; a++) begin
      total += agent(s, a).misses_done;
      if (agent(s, a).latency_max > latency_max) latency_max = agent(s, a).latency_max;
    end
    $display("socket %0d: %0d misses (longest %0d cycles, bound %0d), home %0d reads %0d writebacks %0d cancels, bridge %0d requests %0d snoops",
             s, total, latency_max, tb_cfg::request_bound, fabric[s].home.reads_done, fabric[s].home.wbs_done,
             fabric[s].home.cancels, fabric[s].bridge_requests, fabric[s].bridge_snoops);
  end
  show_link_summary();
  show_error_log();
  g_bound[0].u_bound.report();
  g_bound[1].u_bound.report();
  g_bound[2].u_bound.report();
  g_bound[3].u_bound.report();
  $display("reference model: %0d reads checked, %0d state checks", ref_model.reads_checked, ref_model.state_checks);
  if (ref_model.reads_checked == 0) tb_error("no read was checked");
  for (int s = 0; s < SOCKETS; s++) begin
    if (fabric[s].snoop_txn_deviations != 0)
      tb_error($sformatf("socket %0d: %0d bridge snoops carried a nonzero req_txn", s, fabric[s].snoop_txn_deviations));
    for (int l = 0; l < LINKS; l++) begin
      if (link_err_comps[s][l] != 0 && !errors_expected)
        tb_error($sformatf("link %0d->%0d: %0d LRSP_ERR_COMP on mapped traffic", s, peer_of(s, l), link_err_comps[s][l]));
    end
  end
  if (tb_cfg::errors != 0) $fatal(1, "%0d testbench errors", tb_cfg::errors);
  if (checkers_off) $fatal(1, "no verdict, the RTL checkers were switched off");
  $display("TEST PASSED");
  $finish;
endtask

`include "tb_quad_flows.svh"
`include "tb_quad_races.svh"
`include "tb_quad_random.svh"
`include "tb_quad_headers.svh"
`include "tb_quad_link_fall.svh"
`include "tb_quad_model.svh"
`include "tb_quad_reset.svh"
`include "tb_quad_bridge_reset.svh"
`include "tb_quad_poison.svh"

// TEST SELECTION
// Every test body runs in an initial process of its own, started once
// bring-up is over, so the generated C++ stays in pieces.
string test_name;
int test_cycles;
bit test_go = 0;
int test_claims = 0;
bit test_body_done = 0;

`define QUAD_TESTS(NAMES, BODY) \
  initial begin \
    wait (test_go); \
    if (test_name inside NAMES) begin \
      test_claims++; \
      BODY; \
      test_body_done = 1; \
    end \
  end
`define QUAD_TEST(NAME, BODY) `QUAD_TESTS({NAME}, BODY)

initial begin
  int seed;
  int backpressure;
  if (!$value$plusargs("test=%s", test_name)) test_name = "random_mix";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("cycles=%d", test_cycles)) test_cycles = 20000;
  if ($value$plusargs("phy_latency=%d", tb_phy_cfg::latency)) ;
  if ($value$plusargs("phy_spread=%d", phy_spread)) ;
  if ($value$plusargs("error_ppm=%d", tb_phy_cfg::error_ppm)) ;
  if ($value$plusargs("verbose=%d", tb_cfg::verbose)) ;
  if ($value$plusargs("max_errors=%d", tb_cfg::max_errors)) ;
  if ($value$plusargs("trace_line=%h", tb_cfg::trace_line)) ;
  if ($value$plusargs("flit_trace=%d", flit_trace)) ;
  if ($value$plusargs("beat_trace=%d", beat_trace)) ;
  if ($value$plusargs("phy_drop_low=%d", phy_drop_low)) ;
  if ($value$plusargs("link_up_mode=%d", link_up_mode)) ;
  if ($value$plusargs("phy_noise=%d", phy_noise)) ;
  if (tb_phy_cfg::latency < 2 || tb_phy_cfg::latency + phy_spread > PHY_LATENCY_MAX)
    $fatal(1, "PHY latency out of range");
  tb_rng::seed(longint'(seed));
  noise_state ^= longint'(seed) * 64'h9E37_79B9_7F4A_7C15;
  quad_map();
  ref_model = new();
  for (int s = 0; s < SOCKETS; s++) fabric[s] = new(s, ref_model);
  if ($value$plusargs("backpressure=%d", backpressure))
    for (int s = 0; s < SOCKETS; s++) fabric[s].stall_pm = backpressure;

  // completion bound for the longest PHY latency of the run
  tb_footprint::start(SOCKETS, tb_phy_cfg::latency + phy_spread, tb_phy_cfg::error_ppm != 0 ? 8 : 0);
  if ($test$plusargs("rtl_asserts_off")) begin
    checkers_off = 1;
    $assertoff;
  end
  $display("test %s seed %0d, completion bound %0d cycles (%s)", test_name, seed, tb_cfg::request_bound,
           tb_footprint::text());
  do_reset(1, 10);
  bring_up();
  test_go = 1;
  @(posedge clk);
  if (test_claims == 0) $fatal(1, "unknown test %s", test_name);
  wait (test_body_done);
  finish_test(tb_cfg::drain_limit);
end

`QUAD_TEST("rd_shared_sharers", test_rd_shared_sharers())
`QUAD_TESTS({"rd_own_sharers", "rd_own_sharers_drop_low"}, test_rd_own_sharers())
`QUAD_TEST("upgrade_sharers", test_upgrade_sharers())
`QUAD_TEST("wb_sharers", test_wb_sharers())
`QUAD_TEST("home_snoop_sharers", test_home_snoop_sharers())
`QUAD_TEST("err_unmapped", test_err_unmapped())
`QUAD_TEST("same_cycle_remote", test_same_cycle_remote())
`QUAD_TEST("bi_race_read", test_bi_race_read())
`QUAD_TEST("wb_cross_snoop", test_wb_cross_snoop())
`QUAD_TEST("link_out_of_credit", test_link_out_of_credit())
`QUAD_TEST("link_sleep_busy", test_link_sleep_busy())
`QUAD_TEST("two_links_same_cycle", test_two_links_same_cycle())
`QUAD_TESTS({"random_mix", "random_mix_1", "random_mix_2", "random_mix_3", "random_mix_drop_low", "random_mix_600003",
            "random_mix_600011", "random_mix_600013", "random_mix_600021", "random_mix_600022", "random_mix_600023"},
           test_random_mix(test_cycles))
`QUAD_TESTS({"random_bit_errors", "random_bit_errors_600005", "random_bit_errors_920215",
            "random_bit_errors_920295"}, test_random_mix(test_cycles))
`QUAD_TEST("random_writeback", test_random_writeback(test_cycles))
`QUAD_TESTS({"random_reset", "random_reset_late_up", "random_reset_920236", "random_reset_920246", "random_reset_920277"}, test_random_reset(test_cycles))
`QUAD_TESTS({"random_power", "random_power_drop_low", "random_power_600009", "random_power_600010", "random_power_600019",
            "random_power_600020"}, test_random_power(test_cycles))
`QUAD_TEST("xsnp_three_holders_fall", test_xsnp_three_holders_fall())
`QUAD_TEST("bi_three_holders_fall", test_bi_three_holders_fall())
`QUAD_TEST("model_move_bypass", test_model_move_bypass())
`QUAD_TESTS({"reset_first_cycle", "reset_first_cycle_up"}, test_reset_first_cycle(test_cycles))
`include "tb_quad_stress.svh"
`QUAD_TEST("reset_bridge_alone_0", test_reset_bridge_alone(0, test_cycles))
`QUAD_TEST("reset_bridge_alone_1", test_reset_bridge_alone(1, test_cycles))
`QUAD_TEST("reset_bridge_alone_2", test_reset_bridge_alone(2, test_cycles))
`QUAD_TEST("reset_bridge_alone_3", test_reset_bridge_alone(3, test_cycles))
`QUAD_TEST("home_poison_log", test_home_poison_log())
