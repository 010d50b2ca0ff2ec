// MONITORS
localparam int PhyActive = 0;  // tb_phy_power_e
localparam int PhyEntering = 1;
localparam int PhyLow = 2;
localparam int PhyExiting = 3;

bit link_quiet[SOCKETS] = '{default: 0};  // the PHY transmitter must stay off
logic bridge_rst_n_tap[SOCKETS];
logic [15:0] group_enable[SOCKETS];

// The enables are taken at the en inputs of the tracker clock gates.
for (genvar s = 0; s < SOCKETS; s++) begin : g_gate_tap
  logic [7:0] inbound_enable;
  logic [7:0] outbound_enable;
  for (genvar g = 0; g < 8; g++) begin : g_group
    assign inbound_enable[g]  = g_socket[s].u_duo.u_bridge.u_power_mgr.g_group[g].u_it_gate.en;
    assign outbound_enable[g] = g_socket[s].u_duo.u_bridge.u_power_mgr.g_group[g].u_ot_gate.en;
  end
  assign group_enable[s] = {outbound_enable, inbound_enable};
  assign bridge_rst_n_tap[s] = rst_n && !bridge_reset[s];

  tb_reset_mon #(
      .SOCKET(s)
  ) u_reset_mon (
      .clk(clk),
      .rst_n(bridge_rst_n_tap[s]),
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

tb_power_mon u_power_mon (
    .clk(clk),
    .rst_n(rst_n),
    .bridge_rst_n(bridge_rst_n_tap),
    .phy_power(int'(u_power.power)),
    .phy_state(u_power.state),
    .phy_timer(u_power.timer),
    .exit_standby(u_power.exit_cycles[PM_STANDBY]),
    .exit_sleep(u_power.exit_cycles[PM_SLEEP]),
    .pm_req(pm_req),
    .pm_ack(pm_ack),
    .req_valid(req_in_valid),
    .req(req_in),
    .tx_valid(tx_valid),
    .tx_data(tx_data),
    .group_enable(group_enable)
);

// HELPERS
int fresh_count = 0;

function automatic line_addr_t fresh_line(int home);
  fresh_count++;
  return home_line(home, 30000 + fresh_count);
endfunction

task automatic wait_power(input int state, input int limit, input string what);
  int waited;
  waited = 0;
  while (!(int'(u_power.power) == PhyLow && int'(u_power.state) == state)) begin
    @(posedge clk);
    if (++waited > limit) begin
      show_link_summary();
      show_error_log();
      $fatal(1, "[%0d] %s: link not in power state %0d after %0d cycles", tb_cfg::now, what, state, limit);
    end
  end
endtask

task automatic expect_reg(input int s, input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                          input string name);
  logic [31:0] data;
  apb_read(s, addr, data);
  if ((data & mask) !== (value & mask))
    tb_error($sformatf("socket %0d: %s (%h) reads %h, expected %h under mask %h", s, name, addr, data, value, mask));
endtask

task automatic expect_slverr(input int s, input bit write, input logic [11:0] addr, input string why);
  logic [31:0] data;
  logic error;
  apb_access(s, write, addr, 32'hFFFF_FFFF, data, error);
  if (error !== 1'b1)
    tb_error($sformatf("socket %0d: %s of %h completed without PSLVERR (%s)", s, write ? "write" : "read", addr, why));
endtask

typedef enum int {
  COUNT_SLEEP,
  COUNT_STANDBY,
  COUNT_GROUP_ON,
  COUNT_CYCLES
} tb_count_e;

function automatic longint monitor_count(int s, tb_count_e which);
  case (which)
    COUNT_SLEEP: return u_power_mon.bridge_sleep[s];
    COUNT_STANDBY: return u_power_mon.bridge_standby[s];
    COUNT_GROUP_ON: return u_power_mon.bridge_group_on[s];
    default: return u_power_mon.bridge_cycles[s];
  endcase
endfunction

// A counter is read while it runs, so the value must lie between the
// monitor's counts at the start and at the end of the access.
task automatic expect_counter(input int s, input logic [11:0] addr, input tb_count_e which, input string name);
  logic [31:0] data;
  longint low;
  longint high;
  low = monitor_count(s, which);
  apb_read(s, addr, data);
  high = monitor_count(s, which);

  // The specification does not say whether the cycle in which phy_pm_ack
  // first reports the state counts, so one cycle per entry may be missing.
  if (which == COUNT_SLEEP) low -= u_power_mon.bridge_sleep_entries[s];
  if (which == COUNT_STANDBY) low -= u_power_mon.bridge_standby_entries[s];
  $display("socket %0d: %s reads %0d, testbench monitor %0d to %0d during the read", s, name, data, low, high);
  if (longint'(data) < (low & 64'hFFFF_FFFF) || longint'(data) > (high & 64'hFFFF_FFFF))
    tb_error($sformatf("socket %0d: %s reads %0d, the testbench counted %0d to %0d", s, name, data, low, high));
endtask

// No link went fatal.
task automatic check_no_fatal(input string what);
  logic [31:0] status;
  logic [31:0] errors;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h010, status);
    apb_read(s, 12'h040, errors);
    if (status[10:8] !== 3'b000 || errors[ERR_REPLAY_LIMIT] !== 1'b0 || errors[ERR_LINK_DOWN] !== 1'b0)
      tb_error($sformatf("%s: socket %0d STATUS %h ERR_STATUS %h shows a fatal link error", what, s, status, errors));
  end
endtask

function automatic longint replay_requests();
  return u_mon01.replay_requests + u_mon10.replay_requests;
endfunction

// TEST SELECTION
// WAKE OVERHEAD
// Each socket offers single requests for fresh remote lines while the link
// is in standby or in sleep. The monitor takes the cycles from the request
// at the fabric port to its first flit at the PHY, minus the PHY exit time
// still to run when the request was offered.
task automatic test_pm_wake();
  int states[2] = '{PM_STANDBY, PM_SLEEP};
  int state;
  int largest;
  longint previous;
  int tries;
  u_power_mon.clear_wake();
  u_power_mon.report = 1;
  for (int k = 0; k < 2; k++) begin
    state = states[k];
    for (int s = 0; s < SOCKETS; s++)
      for (int n = 0; n < 4; n++) begin
        previous = u_power_mon.wake_samples[state];
        tries = 0;
        while (u_power_mon.wake_samples[state] == previous) begin
          if (++tries > 6) begin
            tb_error($sformatf("pm_wake: no request of socket %0d was offered in power state %0d in 6 tries", s, state));
            break;
          end
          wait_power(state, 40000, "pm_wake");
          repeat (tb_rng::below(state == PM_SLEEP ? 200 : 40)) @(posedge clk);
          script(s, n, n % 2, fresh_line(1 - s));
          run_script("wake request");
        end
      end
  end
  largest = u_power_mon.wake_max[PM_STANDBY] > u_power_mon.wake_max[PM_SLEEP] ? u_power_mon.wake_max[PM_STANDBY] :
      u_power_mon.wake_max[PM_SLEEP];
  $display("pm_wake: largest wake overhead %0d cycles (standby %0d over %0d requests, sleep %0d over %0d requests), target at most 8",
           largest, u_power_mon.wake_max[PM_STANDBY], u_power_mon.wake_samples[PM_STANDBY], u_power_mon.wake_max[PM_SLEEP],
           u_power_mon.wake_samples[PM_SLEEP]);
  if (u_power_mon.wake_samples[PM_STANDBY] == 0 || u_power_mon.wake_samples[PM_SLEEP] == 0)
    tb_error("pm_wake: a power state has no wake measurement");
  if (largest > 8) tb_error($sformatf("pm_wake: wake overhead %0d cycles is above the 8-cycle target", largest));
endtask

// SLEEP RESIDENCY AND CLOCK ENABLES
// Every 10,240 cycles the 16 agents of socket 0 read 32 fresh lines each,
// homed at socket 1. The figures are taken over the ten periods after the
// first.
localparam int BurstPeriod = 10240;

task automatic test_pm_residency();
  real residency;
  real enables[SOCKETS];
  real worst;
  for (int a = 0; a < REQUESTERS; a++) begin
    agent(0, a).capacity = 64;
    agent(0, a).max_out = 32;
  end
  for (int period = 0; period < 11; period++) begin
    if (period == 1) u_power_mon.clear();
    for (int a = 0; a < REQUESTERS; a++)
      for (int j = 0; j < 32; j++) script(0, a, 0, home_line(1, 40000 + period * 512 + a * 32 + j));
    repeat (BurstPeriod) @(posedge clk);
    if (!all_idle()) tb_error($sformatf("pm_residency: the burst of period %0d did not finish within the period", period));
  end
  residency = 100.0 * real'(u_power_mon.sleep_cycles[0]) / real'(u_power_mon.cycles);
  worst = 0.0;
  for (int s = 0; s < SOCKETS; s++) begin
    enables[s] = 100.0 * real'(u_power_mon.group_on[s]) / real'(16 * u_power_mon.cycles);
    if (enables[s] > worst) worst = enables[s];
  end
  $display("pm_residency: sleep residency %6.2f %% (target at least 50 %%), tracker clock enables %6.2f %% (target at most 15 %%), over %0d cycles",
           residency, worst, u_power_mon.cycles);
  $display("pm_residency: clock enables %6.2f %% at socket 0, %6.2f %% at socket 1, standby %6.2f %% at socket 0",
           enables[0], enables[1], 100.0 * real'(u_power_mon.standby_cycles[0]) / real'(u_power_mon.cycles));
  if (residency < 50.0) tb_error($sformatf("pm_residency: sleep residency %0.2f %% is below the 50 %% target", residency));
  if (worst > 15.0) tb_error($sformatf("pm_residency: tracker clock enables %0.2f %% are above the 15 %% target", worst));
endtask

// RANDOM TRAFFIC ACROSS SLEEP
// Bursts of random traffic from both sockets to lines of both homes, each
// followed by an idle gap that lasts until the PHY reports sleep and then a
// random further stretch. Small caches make most misses evict, so
// writebacks cross the link in both directions.
localparam int PmRandomBursts = 14;
localparam int PmRandomEntries = 10;

task automatic test_pm_random(input int cycles);
  line_addr_t pool[$];
  longint entries[SOCKETS];
  longint writebacks[SOCKETS];
  if (tb_phy_cfg::error_ppm < 2000 || fabric[0].stall_pm == 0)
    tb_error("pm_random: run it with +error_ppm=2000 or more and with +backpressure");
  mix_pool(pool, 24);
  for (int s = 0; s < SOCKETS; s++) begin
    writebacks[s] = fabric[s].bridge_writebacks;
    entries[s] = u_power_mon.bridge_sleep_entries[s];  // the link may sleep during bring-up
    for (int a = 0; a < REQUESTERS; a++) agent(s, a).capacity = 2;
  end

  for (int burst = 0; burst < PmRandomBursts; burst++) begin
    random_phase(pool, pool, 300, 400, cycles / PmRandomBursts);
    wait_power(PM_SLEEP, 40000, $sformatf("pm_random gap %0d", burst));
    repeat (tb_rng::below(600)) @(posedge clk);
  end

  // Socket 0 takes the part of R, as in pm_residency.
  for (int s = 0; s < SOCKETS; s++) entries[s] = u_power_mon.bridge_sleep_entries[s] - entries[s];
  $display("pm_random: %0d sleep entries, %0d reads checked", entries[0], ref_model.reads_checked);
  $display("pm_random: %0d sleep entries at socket 1; bridge writebacks %0d to home 0, %0d to home 1; %0d replay requests",
           entries[1], fabric[0].bridge_writebacks - writebacks[0], fabric[1].bridge_writebacks - writebacks[1],
           replay_requests());
  if (entries[0] < PmRandomEntries)
    tb_error($sformatf("pm_random: %0d sleep entries at socket 0, at least %0d needed", entries[0], PmRandomEntries));
  for (int s = 0; s < SOCKETS; s++)
    if (fabric[s].bridge_writebacks == writebacks[s])
      tb_error($sformatf("pm_random: no writeback crossed the link to home %0d", s));
  if (replay_requests() == 0) tb_error("pm_random: no bit error caused a replay");
  check_no_fatal("pm_random");
endtask

// CRC ERRORS DURING SLEEP ENTRY
// One variant per round, each armed when a socket sends LCTL_PM_REQ for sleep:
//  0  the next idle flit of the other socket is corrupted
//  1  the next idle flit of the requesting socket is corrupted
//  2  two idle flits in both directions are corrupted
//  3  the other socket gets a read at once and its next control flit is corrupted
//  4  the requesting socket gets a read at once and its next control flit is corrupted
task automatic arm_corruption(input int s, input int kind, input int count);
  if (s == 0) begin
    u_phy01.corrupt_kind = kind;
    u_phy01.corrupt_ctl  = -1;
    u_phy01.corrupt_left = count;
  end else begin
    u_phy10.corrupt_kind = kind;
    u_phy10.corrupt_ctl  = -1;
    u_phy10.corrupt_left = count;
  end
endtask

function automatic int corruption_left();
  return u_phy01.corrupt_left + u_phy10.corrupt_left;
endfunction

task automatic disarm_corruption();
  u_phy01.corrupt_left = 0;
  u_phy10.corrupt_left = 0;
endtask

task automatic wait_pm_req(input int target, output int initiator);
  longint previous[SOCKETS];
  int waited;
  for (int s = 0; s < SOCKETS; s++) previous[s] = u_power_mon.ctl_sent[s][LCTL_PM_REQ];
  waited = 0;
  initiator = -1;
  while (initiator < 0) begin
    @(posedge clk);
    for (int s = 0; s < SOCKETS; s++)
      if (u_power_mon.ctl_sent[s][LCTL_PM_REQ] != previous[s]) begin
        // When both ends ask, the lower socket number is the initiator.
        if (u_power_mon.ctl_target[s][LCTL_PM_REQ] == target && initiator < 0) initiator = s;
        previous[s] = u_power_mon.ctl_sent[s][LCTL_PM_REQ];
      end
    if (++waited > 40000) $fatal(1, "[%0d] no LCTL_PM_REQ for power state %0d in %0d cycles", tb_cfg::now, target, waited);
  end
endtask

task automatic settle_and_read(input string what);
  int waited;
  waited = 0;
  while (!(int'(u_power.power) == PhyLow || int'(u_power.power) == PhyActive) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  repeat (1500) @(posedge clk);
  $display("[%0d] %s: PHY power %0d in state %0d", tb_cfg::now, what, u_power.power, u_power.state);
  check_no_fatal(what);
  script(0, 2, 0, fresh_line(1));
  script(1, 2, 1, fresh_line(0));
  run_script({what, ", reads after"});
endtask

task automatic test_replay_sleep_entry();
  int initiator;
  int other;
  longint requests0;
  for (int round = 0; round < 10; round++) begin
    int variant;
    variant = round % 5;
    script(0, 0, 0, fresh_line(1));
    script(1, 0, 0, fresh_line(0));
    run_script("traffic before sleep");
    wait_pm_req(PM_SLEEP, initiator);
    other = 1 - initiator;
    requests0 = replay_requests();
    case (variant)
      0: arm_corruption(other, FLIT_IDLE, 1);
      1: arm_corruption(initiator, FLIT_IDLE, 1);
      2: begin
        arm_corruption(0, FLIT_IDLE, 2);
        arm_corruption(1, FLIT_IDLE, 2);
      end
      3: begin
        arm_corruption(other, FLIT_CONTROL, 1);
        script(other, 1, 0, fresh_line(initiator));
      end
      default: begin
        arm_corruption(initiator, FLIT_CONTROL, 1);
        script(initiator, 1, 0, fresh_line(other));
      end
    endcase
    repeat (600) @(posedge clk);
    if (corruption_left() != 0)
      tb_error($sformatf("replay_sleep_entry round %0d: the armed flit was never sent", round));
    if (replay_requests() == requests0)
      tb_error($sformatf("replay_sleep_entry round %0d: the CRC error caused no replay request", round));
    disarm_corruption();
    run_script("read during sleep entry");
    settle_and_read($sformatf("replay_sleep_entry round %0d variant %0d, socket %0d initiated", round, variant, initiator));
  end
  $display("replay_sleep_entry: %0d replay requests, %0d cycles in sleep", replay_requests(), phy_state_cycles[PM_SLEEP]);
endtask

// HANDSHAKE FLITS WITH CRC ERRORS
// LCTL_PM_REQ and LCTL_PM_ACK occur on every entry. LCTL_PM_NAK and
// LCTL_PM_WAKE need work that arrives during the handshake, so a read is
// offered a few cycles after a request is seen, from either socket.
task automatic test_pm_handshake_crc();
  link_ctl_e kinds[4] = '{LCTL_PM_REQ, LCTL_PM_ACK, LCTL_PM_NAK, LCTL_PM_WAKE};
  int delays[6] = '{0, 2, 5, 9, 14, 20};
  int initiator;
  longint previous;
  int trial;
  for (int k = 0; k < 4; k++) begin
    previous = u_phy01.corrupted_ctl[kinds[k]] + u_phy10.corrupted_ctl[kinds[k]];
    trial = 0;
    while (u_phy01.corrupted_ctl[kinds[k]] + u_phy10.corrupted_ctl[kinds[k]] == previous) begin
      if (trial == 36) begin
        tb_error($sformatf("pm_handshake_crc: no %s flit was sent in %0d trials", kinds[k].name(), trial));
        break;
      end
      u_phy01.corrupt_kind = FLIT_LINK;
      u_phy01.corrupt_ctl  = kinds[k];
      u_phy01.corrupt_left = 1;
      u_phy10.corrupt_kind = FLIT_LINK;
      u_phy10.corrupt_ctl  = kinds[k];
      u_phy10.corrupt_left = 1;
      script(0, 4, 0, fresh_line(1));
      run_script("traffic before a handshake");
      wait_pm_req(trial % 3 == 2 ? PM_SLEEP : PM_STANDBY, initiator);
      if (kinds[k] == LCTL_PM_NAK || kinds[k] == LCTL_PM_WAKE) begin
        repeat (delays[(trial / 2) % 6]) @(posedge clk);
        script(trial % 2, 3, 0, fresh_line(1 - trial % 2));
      end
      repeat (400) @(posedge clk);
      disarm_corruption();
      run_script("handshake trial");
      trial++;
    end
    settle_and_read($sformatf("pm_handshake_crc %s after %0d trials", kinds[k].name(), trial));
  end
  $display("pm_handshake_crc: corrupted REQ %0d, ACK %0d, NAK %0d, WAKE %0d; %0d replay requests",
           u_phy01.corrupted_ctl[LCTL_PM_REQ] + u_phy10.corrupted_ctl[LCTL_PM_REQ],
           u_phy01.corrupted_ctl[LCTL_PM_ACK] + u_phy10.corrupted_ctl[LCTL_PM_ACK],
           u_phy01.corrupted_ctl[LCTL_PM_NAK] + u_phy10.corrupted_ctl[LCTL_PM_NAK],
           u_phy01.corrupted_ctl[LCTL_PM_WAKE] + u_phy10.corrupted_ctl[LCTL_PM_WAKE], replay_requests());
endtask

// LOST LAST FLIT
// The PHY drops a first-time sequenced flit that only idle flits follow as
// far as it can see, in the data direction of a short read burst, three
// times in each direction.
// 20,000 cycles is far beyond the 128-cycle replay time-out, so a burst that
// has not finished by then is taken as a hang.
task automatic test_lost_last_flit();
  int requester;
  for (int direction = 0; direction < 2; direction++)
    for (int round = 0; round < 3; round++) begin
      requester = direction == 0 ? 0 : 1;
      repeat (300) @(posedge clk);
      if (direction == 0) begin
        u_phy10.drop_before_idle = 1;
        u_phy10.drop_idle_run = tb_phy_cfg::latency - 1;
        u_phy10.drop_left = 1;
      end else begin
        u_phy01.drop_before_idle = 1;
        u_phy01.drop_idle_run = tb_phy_cfg::latency - 1;
        u_phy01.drop_left = 1;
      end
      for (int a = 0; a < 4 + round * 4; a++) script(requester, a, a % 3 == 0, fresh_line(1 - requester));
      wait_idle(20000, $sformatf("lost_last_flit burst %0d from socket %0d", round, requester));
      if (u_phy01.drop_left + u_phy10.drop_left != 0)
        tb_error($sformatf("lost_last_flit: burst %0d from socket %0d left no flit to drop", round, requester));
      u_phy01.drop_left = 0;
      u_phy10.drop_left = 0;
    end
  $display("lost_last_flit: %0d flits dropped by the PHY, %0d replayed", u_phy01.dropped + u_phy10.dropped,
           u_mon01.replayed + u_mon10.replayed);
  check_no_fatal("lost_last_flit");
endtask

`include "tb_bridge_reset.svh"

// Agents 0 to 7 of each socket load and store lines of their own socket,
// agents 8 to 15 only load lines of the other socket, so no dirty line
// crosses the link and a lost link loses no written data.
function automatic void split_traffic(int issue_pm, int budget);
  line_addr_t pool[SOCKETS][$];
  for (int s = 0; s < SOCKETS; s++) for (int k = 0; k < 24; k++) pool[s].push_back(shared_line(s, k));
  for (int s = 0; s < SOCKETS; s++) begin
    random_traffic(s, 0, 8, pool[s], issue_pm, 300, budget);
    random_traffic(s, 8, 8, pool[1-s], issue_pm, 0, budget);
  end
endfunction

// The traffic of the reset tests without a fault, as a reference for them.
task automatic test_split_mix(input int cycles);
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "split traffic");
endtask

// The same with a platform reset between two phases.
task automatic test_split_mix_reset(input int cycles);
  test_split_mix(cycles);
  do_reset(1, 20);
  bring_up();
  test_split_mix(cycles);
endtask

task automatic reset_bridge_alone(input int s, input int cycles);
  int held;
  longint first_beats;
  @(negedge clk);
  bridge_reset[s] = 1;
  isolated[s] = 1;
  for (int k = 0; k < SOCKETS; k++) link_up[k] = 0;
  u_phy01.down = 1;
  u_phy10.down = 1;
  held = 0;
  while (end_bridge_transactions(s) || held < cycles) begin
    @(negedge clk);
    held++;

    // A flit may still leave in the cycle in which the fall is seen.
    if (held == 1) for (int k = 0; k < SOCKETS; k++) link_quiet[k] = 1;
    if (held > 5000) $fatal(1, "[%0d] socket %0d: transactions with the bridge still open after %0d reset cycles", tb_cfg::now, s, held);
  end
  void'(end_bridge_transactions(s));

  // The fabric pulses its first credits and an APB read starts its setup
  // phase in the last reset cycle, so both reach the bridge in the first
  // cycle after it. In half the runs the PHY has trained again by then, so
  // the isolated bridge also sees phy_link_up high.
  for (int c = 0; c < CLASSES; c++) fabric[s].egress_hold[c] = 0;
  release_read_setup(s, 12'h010);
  if (noise_next() % 2 == 0) begin
    u_phy01.down = 0;
    u_phy10.down = 0;
    for (int k = 0; k < SOCKETS; k++) link_up[k] = 1;
  end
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

task automatic test_reset_bridge_alone(input int r, input int cycles);
  logic [31:0] status;
  logic [31:0] errors;
  logic [31:0] first;
  int o;  // the socket that keeps running
  int probe[4];  // agents of the accesses after the reset
  longint probe_errors[4];
  longint probe_done[4];
  bit probe_waited;
  bit requests_queued;
  o = 1 - r;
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
  // Requests queued before the reset still go out, so the checks use agents
  // with nothing open, waiting for one where needed.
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
  if (status[6:4] !== {2'b00, link_up[r]})
    tb_error($sformatf("socket %0d: STATUS %h in the first cycle after a bridge-only reset, link_up field is not phy_link_up %b", r,
                       status, link_up[r]));
  run_script("accesses while isolated");
  check_first_cycles(r, "the bridge-only reset", probe_waited || requests_queued ? -1 : probe[0]);
  for (int k = 0; k < 4; k++)
    if (agent(k < 3 ? r : o, probe[k]).error_done != probe_errors[k] + 1 ||
        agent(k < 3 ? r : o, probe[k]).misses_done != probe_done[k])
      tb_error($sformatf("agent %0d/%0d: access %0d after the bridge-only reset did not end with an error",
                         k < 3 ? r : o, probe[k], k));
  expect_reg(r, 12'h040, 32'h0F0, 32'h080, "ERR_STATUS after a bridge-only reset");
  apb_read(r, 12'h044, first);
  if (first[31] !== 1'b1 || first[3:0] !== ERR_ISOLATED)
    tb_error($sformatf("socket %0d: ERR_FIRST %h, expected ERR_ISOLATED", r, first));
  if (irq[r] !== 1'b1) tb_error($sformatf("socket %0d: irq low while isolated", r));
  apb_read(o, 12'h010, status);
  apb_read(o, 12'h040, errors);
  if (status[8] !== 1'b1 || errors[ERR_LINK_DOWN] !== 1'b1 || irq[o] !== 1'b1)
    tb_error($sformatf("socket %0d: STATUS %h ERR_STATUS %h irq %b after its peer's reset, expected link 0 fatal and ERR_LINK_DOWN",
                       o, status, errors, irq[o]));

  // The PHY trains again, and both transmitters must stay off. The running
  // socket stores to its own lines that the isolated socket may still hold,
  // which the lost-link rule allows.
  u_phy01.down = 0;
  u_phy10.down = 0;
  for (int k = 0; k < SOCKETS; k++) link_up[k] = 1;
  begin
    line_addr_t pool[SOCKETS][$];
    for (int s = 0; s < SOCKETS; s++) for (int k = 0; k < 24; k++) pool[s].push_back(shared_line(s, k));
    for (int s = 0; s < SOCKETS; s++) begin
      random_traffic(s, 0, 8, pool[s], 100, 300, 30);
      random_traffic(s, 8, 8, pool[1-s], 100, 0, 30);
    end
  end
  wait_idle(tb_cfg::drain_limit, "traffic while isolated");
  repeat (400) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();
  show_error_log();
  $display("reset_bridge_alone: %0d reads of stale copies unchecked, %0d reads given the memory value", ref_model.stale_reads,
           ref_model.relaxed_reads);

  // platform reset
  for (int k = 0; k < SOCKETS; k++) link_quiet[k] = 0;
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  read_at_release = 1;
  do_reset(1, 20);
  script(0, 0, 1, home_line(0, 2100));
  script(1, 0, 1, home_line(1, 2100));
  wait (release_done[0] && release_done[1]);
  for (int s = 0; s < SOCKETS; s++)
    if (release_data[s] !== ID_VALUE)
      tb_error($sformatf("socket %0d: ID read across the platform reset release gave %h", s, release_data[s]));
  expect_reg(0, 12'h010, 32'h2, 32'h0, "STATUS after a platform reset");
  expect_reg(1, 12'h010, 32'h2, 32'h0, "STATUS after a platform reset");
  for (int s = 0; s < SOCKETS; s++) check_first_cycles(s, "the platform reset", -1);
  bring_up();
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "traffic after the platform reset");
endtask

// LINK DOWN
// The reference model applies the lost-link rule from the fall on, so the
// test checks the local requests that follow it through the shared model.
bit held_by_lost[SOCKETS][line_addr_t];  // lines homed on the socket that the other socket held at the fall

function automatic void note_held_by_lost();
  for (int s = 0; s < SOCKETS; s++) held_by_lost[s].delete();
  foreach (ref_model.relaxed[line]) held_by_lost[ref_model.home_of(line)][line] = 1;
endfunction

function automatic line_addr_t private_line(int home, int k);
  return home_line(home, 4000 + k);
endfunction

function automatic line_addr_t kept_line(int home, int k);
  return shared_line(home, 24 + k);
endfunction

task automatic test_link_down_drain(input int cycles);
  logic [31:0] status;
  logic [31:0] errors;
  logic [31:0] first;
  logic [31:0] pending;
  longint errors_before;
  longint errors_after;
  longint open;
  longint start;
  longint reads_before[SOCKETS];
  line_addr_t picked[SOCKETS][$];
  int stale_writes;
  int memory_checked;

  // Agents 0 to 7 also load and store lines that the other socket never reads.
  // Agent 15 only loads four lines of the other socket that no other agent
  // uses, so the lost socket still holds them at the fall.
  split_traffic(300, -1);
  for (int s = 0; s < SOCKETS; s++) begin
    for (int a = 0; a < 8; a++) for (int k = 0; k < 8; k++) agent(s, a).pool.push_back(private_line(s, k));
    agent(s, 15).budget = 0;
    agent(s, 15).issue_pm = 0;
    for (int k = 0; k < 4; k++) script(s, 15, 0, kept_line(1 - s, k));
  end
  repeat (cycles) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h040, 32'h1FE);
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  @(negedge clk);
  for (int s = 0; s < SOCKETS; s++) link_up[s] = 0;
  u_phy01.down = 1;
  u_phy10.down = 1;
  stop_traffic();
  $display("[%0d] link_down_drain: link 0 down", tb_cfg::now);
  @(negedge clk);
  note_held_by_lost();

  // A flit may still leave in the cycle in which the fall is seen.
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 1;
  open = 0;
  errors_before = 0;
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++) begin
      open += agent(s, a).miss.size();
      errors_before += agent(s, a).error_done;
    end
  start = tb_cfg::now;
  wait_idle(tb_cfg::drain_limit, "drain after link down");
  errors_after = -errors_before;
  for (int s = 0; s < SOCKETS; s++) for (int a = 0; a < REQUESTERS; a++) errors_after += agent(s, a).error_done;
  $display("link_down_drain: %0d requests open at link down, %0d ended with an error, all done in %0d cycles (bound %0d)",
           open, errors_after, tb_cfg::now - start, tb_cfg::request_bound);
  if (open == 0 || errors_after == 0) tb_error("link_down_drain: no transaction was open at link down");
  if (tb_cfg::now - start > tb_cfg::request_bound) tb_error("link_down_drain: the drain took longer than Treq");

  // new requests for remote lines
  errors_before = agent(0, 4).error_done + agent(1, 4).error_done;
  script(0, 4, 0, fresh_line(1));
  script(1, 4, 1, fresh_line(0));
  run_script("requests after link down");
  if (agent(0, 4).error_done + agent(1, 4).error_done - errors_before != 2)
    tb_error("link_down_drain: a request for a remote line after link down did not end with an error");

  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h010, status);
    apb_read(s, 12'h040, errors);
    apb_read(s, 12'h044, first);
    apb_read(s, 12'h064, pending);
    $display("socket %0d after link down: STATUS %h ERR_STATUS %h ERR_FIRST %h IRQ_STATUS %h irq %b", s, status, errors,
             first, pending, irq[s]);
    if (status[8] !== 1'b1) tb_error($sformatf("socket %0d: link 0 not fatal after link down", s));
    if (errors[ERR_LINK_DOWN] !== 1'b1 || pending[ERR_LINK_DOWN] !== 1'b1 || irq[s] !== 1'b1)
      tb_error($sformatf("socket %0d: ERR_LINK_DOWN not logged or no interrupt", s));
    if (first[31] !== 1'b1 || first[3:0] !== ERR_LINK_DOWN || first[11:8] !== 4'd5)
      tb_error($sformatf("socket %0d: ERR_FIRST %h, expected ERR_LINK_DOWN from link 0", s, first));
  end
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();

  // Local requests must now complete without an error, also for lines that
  // the lost socket still holds. Its agents only ever loaded lines homed
  // across the link, so no written value was lost with it, and the value
  // checks stay on for those lines before their next local write.
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  for (int s = 0; s < SOCKETS; s++) reads_before[s] = ref_model.reads_at[s];

  // Lines that the lost socket held at the fall are stored by one local
  // agent and then loaded by another. The lost socket may still hold them.
  stale_writes = 0;
  for (int s = 0; s < SOCKETS; s++) begin
    for (int k = 0; k < 4; k++) if (held_by_lost[s].exists(kept_line(s, k))) picked[s].push_back(kept_line(s, k));
    foreach (held_by_lost[s][line])
      if (picked[s].size() < 8 && !(line inside {picked[s]})) picked[s].push_back(line);
  end
  for (int s = 0; s < SOCKETS; s++)
    foreach (picked[s][k]) begin
      script(s, k, 1, picked[s][k]);
      for (int a = 0; a < REQUESTERS; a++)
        if (agent(1 - s, a).state_of(picked[s][k]) != ST_I) begin
          stale_writes++;
          break;
        end
    end
  $display("[%0d] link_down_drain: %0d and %0d local stores to lines the lost socket held, %0d of them still held there",
           tb_cfg::now, picked[0].size(), picked[1].size(), stale_writes);
  if (picked[0].size() + picked[1].size() == 0) tb_error("link_down_drain: the lost socket held no line at the fall");
  run_script("local stores to lines the lost socket held");
  for (int s = 0; s < SOCKETS; s++) foreach (picked[s][k]) script(s, 8 + k, 0, picked[s][k]);
  run_script("local loads after the stores");

  // local traffic over the shared and the private lines
  $display("[%0d] link_down_drain: local traffic", tb_cfg::now);
  for (int s = 0; s < SOCKETS; s++) begin
    line_addr_t pool[$];
    for (int k = 0; k < 24; k++) pool.push_back(shared_line(s, k));
    for (int k = 0; k < 8; k++) pool.push_back(private_line(s, k));
    random_traffic(s, 0, REQUESTERS, pool, 100, 300, 30);
  end
  wait_idle(tb_cfg::drain_limit, "local traffic after link down");
  repeat (400) @(posedge clk);

  // Memory must hold the last written value of every line that the model
  // still vouches for.
  memory_checked = 0;
  foreach (ref_model.value[line]) begin
    if (!ref_model.memory_known(line)) continue;
    memory_checked++;
    if (fabric[ref_model.home_of(line)].home.read_memory(line) !== ref_model.value[line])
      tb_error($sformatf("line %h: memory at socket %0d differs from the last written value after link down", line,
                         ref_model.home_of(line)));
  end
  $display("link_down_drain: %0d and %0d reads checked after link down, %0d given the memory value, %0d lines checked in memory",
           ref_model.reads_at[0] - reads_before[0], ref_model.reads_at[1] - reads_before[1], ref_model.relaxed_reads,
           memory_checked);
  for (int s = 0; s < SOCKETS; s++)
    if (ref_model.reads_at[s] == reads_before[s])
      tb_error($sformatf("link_down_drain: no read checked at socket %0d after link down", s));
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();

  // recovery
  u_phy01.down = 0;
  u_phy10.down = 0;
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 0;
  do_reset(1, 20);
  bring_up();
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "traffic after the platform reset");
endtask

// REPLAY LIMIT WITH THE LINK UP
// Socket 0 may resend nothing, so the first control flit that the PHY
// corrupts on its way to socket 1 ends the link at socket 0 while
// phy_link_up stays high at both ends. Socket 1 learns of it only when its
// own replays run out. Remote readers only load, so the lost-link rule
// leaves every written value checkable.
task automatic test_replay_limit_fatal(input int cycles);
  logic [31:0] status[SOCKETS];
  logic [31:0] errors[SOCKETS];
  longint reads_before[SOCKETS];
  int waited;
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h040, 32'h1FE);
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  apb_write(0, 12'h024, 32'h0);
  u_phy01.corrupt_kind = FLIT_CONTROL;
  u_phy01.corrupt_left = 1;
  waited = 0;
  while (!link_lost[0]) begin
    @(posedge clk);
    if (++waited > 20000) $fatal(1, "replay_limit_fatal: socket 0 kept sending after the corrupted flit");
  end
  link_quiet[0] = 1;
  if (!ref_model.lost.exists(0) || !ref_model.lost[0].exists(1))
    tb_error("replay_limit_fatal: the reference model did not apply the lost-link rule");
  repeat (cycles / 2) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "drain after the replay limit");
  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h010, status[s]);
    apb_read(s, 12'h040, errors[s]);
    $display("[%0d] replay_limit_fatal: socket %0d STATUS %h ERR_STATUS %h, transmitter stopped %0d", tb_cfg::now, s,
             status[s], errors[s], link_lost[s]);
  end
  if (status[0][8] !== 1'b1 || status[0][4] !== 1'b1 || errors[0][ERR_REPLAY_LIMIT] !== 1'b1)
    tb_error("replay_limit_fatal: socket 0 shows no replay-limit error on a link that is still up");
  if (errors[0][ERR_LINK_DOWN] !== 1'b0) tb_error("replay_limit_fatal: socket 0 logged ERR_LINK_DOWN");

  // local traffic, checked through the lost-link rule
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  for (int s = 0; s < SOCKETS; s++) reads_before[s] = ref_model.reads_at[s];
  for (int s = 0; s < SOCKETS; s++) begin
    line_addr_t pool[$];
    for (int k = 0; k < 24; k++) pool.push_back(shared_line(s, k));
    random_traffic(s, 0, REQUESTERS, pool, 100, 300, 30);
  end
  wait_idle(tb_cfg::drain_limit, "local traffic after the replay limit");
  $display("replay_limit_fatal: %0d and %0d reads checked after the error, %0d given the memory value",
           ref_model.reads_at[0] - reads_before[0], ref_model.reads_at[1] - reads_before[1], ref_model.relaxed_reads);
  for (int s = 0; s < SOCKETS; s++)
    if (ref_model.reads_at[s] == reads_before[s])
      tb_error($sformatf("replay_limit_fatal: no read checked at socket %0d after the error", s));

  // recovery
  u_phy01.corrupt_left = 0;
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 0;
  do_reset(1, 20);
  bring_up();
  split_traffic(300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "traffic after the platform reset");
endtask

// LINK DOWN WITH A FULL SEND QUEUE
// Socket 1 reads lines homed at socket 0 as fast as it can, so the home agent
// of socket 0 feeds read data toward the link, and socket 0 reads a few lines
// of socket 1. The PHY then loses every flit of socket 0, no ack comes back,
// the replay buffer fills and the read data backs up in the bridge. The link
// falls once socket 0 has sent no new sequenced flit for FullCycles cycles
// with at least FullBacklog lines of read data from its home agent not yet
// sent. The depth of the inbound send queue is not in the specification, so
// the backlog is the measure of a full queue.
localparam int FullCycles = 32;
localparam int FullBacklog = 16;  // lines of read data waiting in socket 0's bridge

longint home_data_beats;  // read data beats from socket 0's home agent to its bridge

always @(posedge clk) begin
  fab_dat_t dat;
  dat = fab_dat_t'(dat_in[0]);
  if (!rst_n) home_data_beats = 0;
  else if (dat_in_valid[0] === 1'b1 && dat.op == FDAT_DATA && dat.src == NODE_HOME_BASE) home_data_beats++;
end

task automatic test_link_down_send_full(input int cycles);
  line_addr_t pool[$];
  longint open;
  longint open_remote;
  longint errors_before;
  longint errors_after;
  longint start;
  longint backlog;
  longint reads_before;
  int full;
  int waited;
  int seq_seen;

  for (int a = 0; a < REQUESTERS; a++) begin
    pool.delete();
    for (int j = 0; j < 4096; j++) pool.push_back(home_line(0, 65536 + j * REQUESTERS + a));
    agent(1, a).pool = pool;
    agent(1, a).sequential = 1;
    agent(1, a).cursor = 0;
    agent(1, a).issue_pm = 1000;
    agent(1, a).store_pm = 0;
    agent(1, a).max_out = 8;
    agent(1, a).capacity = 16;
    agent(1, a).budget = -1;
  end
  pool.delete();
  for (int k = 0; k < 64; k++) pool.push_back(home_line(1, 12000 + k));
  random_traffic(0, 0, 4, pool, 200, 0, -1);
  repeat (cycles) @(posedge clk);

  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  u_phy01.mute = 1;
  $display("[%0d] link_down_send_full: socket 0 flits lost from now", tb_cfg::now);
  full = 0;
  backlog = 0;
  waited = 0;
  seq_seen = u_mon01.next_seq;
  while (full < FullCycles || backlog < FullBacklog) begin
    @(posedge clk);
    waited++;
    backlog = (home_data_beats - u_mon01.data_first) / 2;
    if (u_mon01.next_seq == seq_seen) full++;
    else full = 0;
    seq_seen = u_mon01.next_seq;
    if (waited > 600) break;
  end
  $display("[%0d] link_down_send_full: transmitter blocked for %0d cycles, %0d lines of read data waiting in the bridge, %0d DAT beats held in the fabric, %0d cycles after the loss began",
           tb_cfg::now, full, backlog, fabric[0].dat_backlog(), waited);
  if (full < FullCycles || backlog < FullBacklog)
    tb_error("link_down_send_full: the send path toward the link never filled, the fall would test nothing");

  @(negedge clk);
  for (int s = 0; s < SOCKETS; s++) link_up[s] = 0;
  u_phy01.down = 1;
  u_phy10.down = 1;
  u_phy01.mute = 0;
  stop_traffic();
  @(negedge clk);
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 1;

  open = 0;
  open_remote = 0;
  errors_before = 0;
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++) begin
      open += agent(s, a).miss.size();
      if (s == 1) open_remote += agent(s, a).miss.size();
      errors_before += agent(s, a).error_done;
    end
  start = tb_cfg::now;
  wait_idle(tb_cfg::drain_limit, "drain after link down with a full send queue");
  errors_after = -errors_before;
  for (int s = 0; s < SOCKETS; s++) for (int a = 0; a < REQUESTERS; a++) errors_after += agent(s, a).error_done;
  $display("link_down_send_full: %0d requests open at link down, %0d ended with an error, all done in %0d cycles",
           open, errors_after, tb_cfg::now - start);
  if (open_remote == 0) tb_error("link_down_send_full: socket 1 had no read open at link down");

  // The credits of the last responses are still on their way back when the
  // fabric goes idle, as in the other credit checks.
  repeat (400) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) fabric[s].check_credits();

  // Socket 0 still serves its own agents, and socket 1's requests for
  // socket 0 lines end with an error.
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  reads_before = ref_model.reads_checked;
  for (int a = 0; a < 4; a++) script(0, a, a % 2, home_line(0, 200000 + a));
  run_script("local requests after link down");
  if (ref_model.reads_checked == reads_before) tb_error("link_down_send_full: no local read checked after link down");
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  errors_before = agent(1, 0).error_done;
  script(1, 0, 0, home_line(0, 200100));
  run_script("remote request after link down");
  if (agent(1, 0).error_done != errors_before + 1)
    tb_error("link_down_send_full: a request for a line across the dead link did not end with an error");
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;

  // recovery
  u_phy01.down = 0;
  u_phy10.down = 0;
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 0;
  do_reset(1, 20);
  bring_up();
  split_traffic(300, -1);
  repeat (2000) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "traffic after the platform reset");
endtask

// REGISTERS
typedef struct {
  logic [11:0] addr;
  logic [31:0] mask;  // writable bits
  logic [31:0] reset;
  string name;
} tb_reg_t;

task automatic test_regs();
  tb_reg_t fields[$];
  logic [31:0] value;
  logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
  line_addr_t line;
  longint crc_injected;
  fields.push_back('{12'h014, 32'h0000_FF01, 32'h1, "CTRL"});
  fields.push_back('{12'h020, 32'h0000_FFFF, 32'h1, "ROTATE_QUANTUM"});
  fields.push_back('{12'h024, 32'h0000_00FF, 32'h8, "REPLAY_LIMIT"});
  fields.push_back('{12'h028, 32'h0000_00FF, 32'h10, "BI_PACK_TIMEOUT"});
  fields.push_back('{12'h02C, 32'h0000_00FF, 32'h8, "FILTER_WAKE_DELAY"});
  fields.push_back('{12'h030, 32'h0000_FFFF, 32'd64, "STANDBY_IDLE"});
  fields.push_back('{12'h034, 32'h0000_FFFF, 32'd1024, "SLEEP_IDLE"});
  fields.push_back('{12'h060, 32'h0000_01FE, 32'h0F0, "IRQ_ENABLE"});
  for (int r = 0; r < ADDR_RANGES; r++) begin
    fields.push_back('{12'h100 + 12'(16 * r), 32'h0FFF_FFFF, 32'h0, $sformatf("ADDR_BASE %0d", r)});
    fields.push_back('{12'h104 + 12'(16 * r), 32'h0FFF_FFFF, 32'h0, $sformatf("ADDR_LIMIT %0d", r)});
    fields.push_back('{12'h108 + 12'(16 * r), 32'h0000_0031, 32'h0, $sformatf("ADDR_ATTR %0d", r)});
  end

  // reset values, read from the first cycle after a platform reset
  // STATUS shows phy_link_up as it is at the read, so it must not change then.
  link_up_delay = -1;
  do_reset(1, 10);
  link_up_delay = -2;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h010, value);
    if (value[0] !== 1'b0 || value[1] !== 1'b0 || value[6:4] !== {2'b00, link_up[s]} || value[10:8] !== 3'b000 ||
        value[21:16] !== 6'd0 || (value & ~32'h003F_0773) !== 0)
      tb_error($sformatf("socket %0d: STATUS reads %h after reset", s, value));
    expect_reg(s, 12'h000, '1, 32'h5346_5842, "ID");
    expect_reg(s, 12'h004, '1, 32'h0001_0000, "VERSION");
    expect_reg(s, 12'h008, '1, 32'h1040_4012, "BUILD");
    expect_reg(s, 12'h00C, '1, 32'(s), "SOCKET");
    foreach (fields[k]) expect_reg(s, fields[k].addr, '1, fields[k].reset, fields[k].name);
    expect_reg(s, 12'h040, '1, 32'h0, "ERR_STATUS");
    expect_reg(s, 12'h044, '1, 32'h0, "ERR_FIRST");
    expect_reg(s, 12'h048, '1, 32'h0, "ERR_ADDR_LO");
    expect_reg(s, 12'h04C, '1, 32'h0, "ERR_ADDR_HI");
    expect_reg(s, 12'h050, '1, 32'h0, "ERR_COUNT");
    expect_reg(s, 12'h054, '1, 32'h0, "CRC_COUNT");
    expect_reg(s, 12'h064, '1, 32'h0, "IRQ_STATUS");
    expect_counter(s, 12'h20C, COUNT_SLEEP, "LINK_SLEEP after reset");
    expect_counter(s, 12'h210, COUNT_STANDBY, "LINK_STANDBY after reset");
    expect_counter(s, 12'h280, COUNT_GROUP_ON, "GROUP_ON after reset");
    expect_counter(s, 12'h284, COUNT_CYCLES, "CYCLES after reset");

    expect_reg(s, 12'h200, '1, 32'h0, "LINK_DATA_FIRST after reset");
    expect_reg(s, 12'h208, '1, 32'h0, "LINK_REPLAYED after reset");
    for (int addr = 12'h220; addr <= 12'h250; addr += 4) expect_slverr(s, 0, 12'(addr), "no link 1 or 2 in duo");
    expect_slverr(s, 0, 12'h011, "unaligned");
    expect_slverr(s, 1, 12'h016, "unaligned");
    expect_slverr(s, 0, 12'h018, "unlisted");
    expect_slverr(s, 0, 12'h038, "unlisted");
    expect_slverr(s, 0, 12'h058, "unlisted");
    expect_slverr(s, 0, 12'h068, "unlisted");
    expect_slverr(s, 0, 12'h180, "no range 8");
    expect_slverr(s, 0, 12'h288, "unlisted");
    expect_slverr(s, 1, 12'hFFC, "unlisted");

    // an erroring write to CTRL's word changes nothing
    expect_reg(s, 12'h014, '1, 32'h1, "CTRL after an unaligned write");

    // RO registers ignore writes without an error
    apb_write(s, 12'h000, 32'h0);
    apb_write(s, 12'h010, 32'hFFFF_FFFF);
    apb_write(s, 12'h044, 32'hFFFF_FFFF);
    apb_write(s, 12'h064, 32'hFFFF_FFFF);
    expect_reg(s, 12'h000, '1, 32'h5346_5842, "ID after a write");
    expect_reg(s, 12'h044, '1, 32'h0, "ERR_FIRST after a write");
    expect_reg(s, 12'h064, '1, 32'h0, "IRQ_STATUS after a write");

    // every writable field
    foreach (fields[k]) begin
      foreach (patterns[p]) begin
        apb_write(s, fields[k].addr, patterns[p]);
        expect_reg(s, fields[k].addr, '1, patterns[p] & fields[k].mask, fields[k].name);
      end
      apb_write(s, fields[k].addr, 32'h0);
      expect_reg(s, fields[k].addr, '1, 32'h0, fields[k].name);
      apb_write(s, fields[k].addr, fields[k].reset);
      expect_reg(s, fields[k].addr, '1, fields[k].reset, fields[k].name);
    end
    if (irq[s] !== 1'b0) tb_error($sformatf("socket %0d: irq raised by register writes", s));
  end

  // counters against the monitors over a run with idle gaps and CRC errors
  bring_up();
  crc_injected = u_phy01.corrupted[FLIT_CONTROL] + u_phy01.corrupted[FLIT_DATA];
  for (int round = 0; round < 3; round++) begin
    u_phy01.corrupt_kind = FLIT_CONTROL;
    u_phy01.corrupt_ctl = -1;
    u_phy01.corrupt_left = 1;
    for (int a = 0; a < 8; a++) begin
      script(0, a, a % 2, fresh_line(1));
      script(1, a, 0, fresh_line(0));
    end
    run_script("register run traffic");
    repeat (round == 0 ? 300 : 1500) @(posedge clk);
  end
  crc_injected = u_phy01.corrupted[FLIT_CONTROL] + u_phy01.corrupted[FLIT_DATA] - crc_injected;
  if (crc_injected == 0) tb_error("regs: no CRC error was injected");
  wait_power(PM_SLEEP, 40000, "regs");
  for (int s = 0; s < SOCKETS; s++) begin
    expect_counter(s, 12'h20C, COUNT_SLEEP, "LINK_SLEEP");
    expect_counter(s, 12'h210, COUNT_STANDBY, "LINK_STANDBY");
    expect_counter(s, 12'h280, COUNT_GROUP_ON, "GROUP_ON");
    expect_counter(s, 12'h284, COUNT_CYCLES, "CYCLES");
    expect_reg(s, 12'h010, 32'h0003_0000, 32'h0002_0000, "STATUS.link_pm in sleep");
  end
  $display("regs: testbench link monitors, link 0->1 %0d first-time data flits, %0d slots, %0d replayed; link 1->0 %0d, %0d, %0d",
           u_mon01.data_first, u_mon01.slots, u_mon01.replayed, u_mon10.data_first, u_mon10.slots, u_mon10.replayed);
  // The monitors see every flit on the wire, so the data and replay counts
  // agree exactly. Their slot count also runs in standby and sleep, which
  // LINK_SLOTS leaves out, so it only bounds the register.
  expect_reg(0, 12'h200, '1, 32'(u_mon01.data_first), "LINK_DATA_FIRST");
  expect_reg(1, 12'h200, '1, 32'(u_mon10.data_first), "LINK_DATA_FIRST");
  expect_reg(0, 12'h208, '1, 32'(u_mon01.replayed), "LINK_REPLAYED");
  expect_reg(1, 12'h208, '1, 32'(u_mon10.replayed), "LINK_REPLAYED");
  for (int s = 0; s < SOCKETS; s++) begin
    longint first_sent = s == 0 ? u_mon01.data_first : u_mon10.data_first;
    longint wire_slots = s == 0 ? u_mon01.slots : u_mon10.slots;
    apb_read(s, 12'h204, value);
    if (value < first_sent || value > wire_slots)
      tb_error($sformatf("socket %0d: LINK_SLOTS %0d outside %0d (data flits) to %0d (monitor slots)", s, value,
                         first_sent, wire_slots));
  end
  expect_reg(1, 12'h054, '1, 32'(crc_injected), "CRC_COUNT");
  expect_reg(0, 12'h054, '1, 32'h0, "CRC_COUNT");
  expect_reg(1, 12'h040, 32'h1FE, 32'h008, "ERR_STATUS after CRC errors");
  expect_reg(1, 12'h044, '1, 32'h0, "ERR_FIRST after CRC errors only");
  expect_reg(1, 12'h050, '1, 32'h0, "ERR_COUNT after CRC errors only");
  if (irq[1] !== 1'b0) tb_error("socket 1: irq for ERR_CRC, which is not enabled");

  // interrupt of an injected error
  apb_write(0, 12'h060, 32'h0F2);
  line = unmapped_line(77);
  script(0, 5, 0, line);
  run_script("unmapped read");
  repeat (4) @(posedge clk);
  expect_reg(0, 12'h040, 32'h1FE, 32'h002, "ERR_STATUS after an unmapped read");
  expect_reg(0, 12'h044, 32'h8000_0F0F, 32'h8000_0001, "ERR_FIRST after an unmapped read");
  expect_reg(0, 12'h048, '1, line[31:0], "ERR_ADDR_LO");
  expect_reg(0, 12'h04C, '1, {22'd0, line[41:32]}, "ERR_ADDR_HI");
  expect_reg(0, 12'h050, '1, 32'h1, "ERR_COUNT");
  expect_reg(0, 12'h064, '1, 32'h002, "IRQ_STATUS");
  if (irq[0] !== 1'b1) tb_error("socket 0: no interrupt for an enabled ERR_UNMAPPED");
  apb_write(0, 12'h040, 32'h002);
  repeat (2) @(posedge clk);
  if (irq[0] !== 1'b0) tb_error("socket 0: irq still high after ERR_STATUS was cleared");
  expect_reg(0, 12'h040, '1, 32'h0, "ERR_STATUS after the clear");
  expect_reg(0, 12'h044, 32'h8000_0000, 32'h0, "ERR_FIRST.valid after the clear");
  expect_reg(0, 12'h050, '1, 32'h1, "ERR_COUNT after the clear");
  apb_write(0, 12'h060, 32'h0F0);
  apb_write(1, 12'h040, 32'h008);
  expect_reg(1, 12'h040, '1, 32'h0, "ERR_STATUS after the clear");
endtask

// RETENTION WAKE
// Each round exports lines of one fresh filter set of socket 1 while its
// ways leave retention. Socket 0 reads line A, and d cycles later socket 1
// reads A (a lookup of the waking way) and socket 0 reads line B of the same
// set. Socket 1 then takes both lines back with RdOwn, which empties the
// ways again.
task automatic test_retention_wake();
  int offsets[8] = '{0, 2, 4, 7, 11, 16, 30, 45};
  line_addr_t a_line;
  line_addr_t b_line;
  logic [FILTER_WAYS-1:0] seen;
  for (int s = 0; s < SOCKETS; s++)
    if (way_retain[s] !== '1) tb_error($sformatf("socket %0d: filter_way_retain %h with an empty filter", s, way_retain[s]));
  for (int round = 0; round < 16; round++) begin
    int set;
    int offset;
    set = 100 + round;
    offset = offsets[round % 8];
    if (round == 8) apb_write(1, 12'h02C, 32'd40);
    a_line = set_line(1, set, 1);
    b_line = set_line(1, set, 2);
    script(0, 0, 0, a_line);
    repeat (offset) @(posedge clk);
    script(1, 0, 0, a_line);
    script(0, 1, round % 2, b_line);
    seen = '1;
    while (!all_idle()) begin
      @(posedge clk);
      seen &= way_retain[1];
    end
    if (seen[0] !== 1'b0 || seen[1] !== 1'b0)
      tb_error($sformatf("round %0d: ways 0 and 1 of socket 1 were not both taken out of retention (%h)", round, seen));
    script(1, 1, 1, a_line);
    script(1, 2, 1, b_line);
    run_script("lines taken back");
    repeat (20) @(posedge clk);
    if (way_retain[1] !== '1)
      tb_error($sformatf("round %0d: filter_way_retain of socket 1 is %h with no line exported", round, way_retain[1]));
    if (way_retain[0] !== '1) tb_error($sformatf("round %0d: filter_way_retain of socket 0 is %h", round, way_retain[0]));
  end
  apb_write(1, 12'h02C, 32'd8);
endtask
