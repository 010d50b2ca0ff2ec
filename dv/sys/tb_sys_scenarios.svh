// DIRECTED FLOWS
task automatic run_script(input string what);
  wait_idle(tb_cfg::drain_limit, what);
endtask

task automatic test_rd_shared_remote();
  line_addr_t line;
  for (int k = 0; k < 8; k++) begin
    line = home_line(1, 100 + k);
    script(0, k, 0, line);
    run_script("first remote read");
    expect_state(0, k, line, ST_E);
    script(0, k + 8, 0, line);
    run_script("second remote read");
    expect_state(0, k, line, ST_S);
    expect_state(0, k + 8, line, ST_S);
    script(1, k, 0, line);
    run_script("home read");
    expect_state(1, k, line, ST_S);
  end
endtask

task automatic test_rd_own_remote();
  line_addr_t line;
  for (int k = 0; k < 8; k++) begin
    line = home_line(1, 200 + k);
    script(0, k, 1, line);
    run_script("remote RdOwn");
    expect_state(0, k, line, ST_M);
    script(1, k, 0, line);
    run_script("home read of a remote owner");
    expect_state(0, k, line, ST_O);
    expect_state(1, k, line, ST_S);
    script(0, k + 8, 1, line);
    run_script("second remote RdOwn");
    expect_state(0, k, line, ST_I);
    expect_state(1, k, line, ST_I);
    expect_state(0, k + 8, line, ST_M);
  end
endtask

task automatic test_upgrade_remote();
  line_addr_t line;
  for (int k = 0; k < 8; k++) begin
    line = home_line(1, 300 + k);
    script(0, k, 0, line);
    run_script("read");
    script(0, k + 8, 0, line);
    script(1, k, 0, line);
    run_script("sharers");
    script(0, k, 1, line);
    run_script("upgrade");
    expect_state(0, k, line, ST_M);
    expect_state(0, k + 8, line, ST_I);
    expect_state(1, k, line, ST_I);
  end
endtask

task automatic test_wb_remote();
  for (int a = 0; a < 4; a++) agent(0, a).capacity = 2;
  for (int k = 0; k < 24; k++) script(0, k % 4, 1, home_line(1, 400 + k));
  run_script("dirty lines");
  for (int k = 0; k < 24; k++) script(1, k % 8, 0, home_line(1, 400 + k));
  for (int k = 0; k < 24; k++) script(0, 8 + k % 8, 0, home_line(1, 400 + k));
  run_script("read back");
  if (fabric[1].home.wbs_done == 0) tb_error("no writeback reached the home agent");
endtask

// DR-6: a writeback of the owned copy from a socket that is only a sharer.
task automatic test_dr6_owner_writeback();
  line_addr_t line;
  agent(0, 0).capacity = 1;
  for (int k = 0; k < 8; k++) begin
    line = home_line(1, 500 + k);
    script(0, 0, 1, line);
    run_script("owner");
    script(0, 1, 0, line);
    run_script("second reader in the owner socket");
    expect_state(0, 0, line, ST_O);
    script(0, 0, 0, home_line(1, 600 + k));
    run_script("eviction of the O copy");
    script(1, 2, 1, line);
    run_script("home RdOwn");
    expect_state(0, 1, line, ST_I);
    script(0, 1, 0, line);
    run_script("stale reader");
  end
endtask

task automatic test_home_snoop_remote_owner();
  line_addr_t line;
  for (int k = 0; k < 8; k++) begin
    line = home_line(1, 700 + k);
    script(0, k, 1, line);
    run_script("remote owner");
    script(1, k, 0, line);
    run_script("home read");
    script(1, k + 8, 1, line);
    run_script("home write");
    expect_state(0, k, line, ST_I);
    expect_state(1, k + 8, line, ST_M);
  end
endtask

task automatic test_err_unmapped();
  script(0, 0, 0, unmapped_line(1));
  script(0, 1, 1, unmapped_line(2));
  script(1, 0, 0, unmapped_line(3));
  script(1, 1, 1, unmapped_line(4));
  run_script("unmapped accesses");
  if (agent(0, 0).error_done != 1 || agent(0, 1).error_done != 1 || agent(1, 0).error_done != 1 ||
      agent(1, 1).error_done != 1)
    tb_error("unmapped accesses did not all complete with an error");
  script(0, 0, 0, home_line(1, 800));
  run_script("access after the errors");
endtask

task automatic test_same_line_burst();
  line_addr_t line;
  for (int round = 0; round < 8; round++) begin
    line = home_line(round % 2 == 0 ? 1 : 0, 900 + round);
    for (int a = 0; a < REQUESTERS; a++) script(round % 2, a, (a + round) % 3 == 0, line);
    run_script("same-line burst");
    for (int a = 0; a < REQUESTERS; a++) script(1 - round % 2, a, a % 4 == 0, line);
    run_script("same-line burst from the home socket");
  end
endtask

// DR-1 at the top level: a second request of the line is timed around the
// owner's CompAck, which leaves the agent a fixed time after its grant.
task automatic test_dr1(input int first_offset, input int last_offset);
  line_addr_t line;
  int k;
  tb_cfg::ack_delay_min = 8;
  tb_cfg::ack_delay_max = 8;
  k = 0;
  for (int offset = first_offset; offset <= last_offset; offset++) begin
    for (int s = 0; s < SOCKETS; s++) begin
      line = home_line(1 - s, 1000 + k);
      k++;
      script(s, 0, 1, line);
      while (agent(s, 0).misses_done + agent(s, 0).error_done == 0 || agent(s, 0).miss.size() != 0) @(posedge clk);
      repeat (8 + offset) @(posedge clk);
      script(s, 1, offset % 2 == 0, line);
      script(s, 2, 0, line);
      run_script("request at retirement");
      agent(s, 0).misses_done = 0;
      agent(s, 0).error_done = 0;
    end
  end
  tb_cfg::ack_delay_min = 0;
  tb_cfg::ack_delay_max = 3;
endtask

// RANDOM TRAFFIC
task automatic random_phase(input line_addr_t pool0[$], input line_addr_t pool1[$], input int issue_pm,
                            input int store_pm, input int cycles);
  random_traffic(0, 0, REQUESTERS, pool0, issue_pm, store_pm, -1);
  random_traffic(1, 0, REQUESTERS, pool1, issue_pm, store_pm, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "random phase");
endtask

function automatic void mix_pool(output line_addr_t pool[$], input int per_home);
  pool.delete();
  for (int k = 0; k < per_home; k++) begin
    pool.push_back(shared_line(0, k));
    pool.push_back(shared_line(1, k));
  end
endfunction

function automatic void set_pool(output line_addr_t pool[$], input int home, input int set, input int lines);
  pool.delete();
  for (int k = 0; k < lines; k++) pool.push_back(set_line(home, set, k));
endfunction

task automatic test_random_mix(input int cycles);
  line_addr_t pool[$];
  mix_pool(pool, 24);
  random_phase(pool, pool, 300, 300, cycles);
endtask

task automatic test_dr2_pin_inflight(input int cycles);
  line_addr_t pool[$];
  set_pool(pool, 1, 5, 40);
  tb_cfg::ack_delay_max = 16;
  random_traffic(0, 0, REQUESTERS, pool, 400, 200, -1);
  random_traffic(1, 0, 4, pool, 100, 300, -1);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_dr7_evict_stress(input int cycles);
  line_addr_t pool[$];
  set_pool(pool, 1, 7, 48);
  random_traffic(0, 0, REQUESTERS, pool, 500, 700, -1);
  random_traffic(1, 0, 8, pool, 100, 800, -1);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_dr8_wb_cross_snoop(input int cycles);
  line_addr_t pool[$];
  for (int k = 0; k < 8; k++) pool.push_back(home_line(1, 1200 + k));
  for (int a = 0; a < REQUESTERS; a++) agent(0, a).capacity = 1;
  random_traffic(0, 0, REQUESTERS, pool, 300, 800, -1);
  random_traffic(1, 0, REQUESTERS, pool, 100, 600, -1);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_evict_vs_wb(input int cycles);
  line_addr_t pool[$];
  set_pool(pool, 1, 9, 40);
  for (int a = 0; a < REQUESTERS; a++) agent(0, a).capacity = 2;
  random_traffic(0, 0, REQUESTERS, pool, 400, 600, -1);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_filter_stale_tag(input int cycles);
  line_addr_t pool[$];
  set_pool(pool, 1, 11, 20);
  tb_cfg::ack_delay_min = 8;
  tb_cfg::ack_delay_max = 16;
  random_traffic(0, 0, REQUESTERS, pool, 300, 0, -1);
  random_traffic(1, 0, 4, pool, 50, 500, -1);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_wb_pull();
  for (int a = 0; a < REQUESTERS; a++) begin
    agent(0, a).capacity = 1;
    for (int k = 0; k < 12; k++) script(0, a, 1, home_line(1, 1300 + a * 16 + k));
  end
  run_script("writebacks");
  for (int a = 0; a < REQUESTERS; a++)
    for (int k = 0; k < 12; k++) script(1, a, 0, home_line(1, 1300 + a * 16 + k));
  run_script("read back at the home");
  if (fabric[1].home.wbs_done < 100) tb_error($sformatf("only %0d writebacks reached the home agent", fabric[1].home.wbs_done));
endtask

task automatic test_snoop_cross_upgrade(input int cycles);
  line_addr_t pool[$];
  for (int k = 0; k < 4; k++) pool.push_back(home_line(1, 1600 + k));
  for (int a = 0; a < REQUESTERS; a++) agent(0, a).capacity = 8;
  random_traffic(0, 0, REQUESTERS, pool, 60, 400, -1);
  random_traffic(1, 0, REQUESTERS, pool, 20, 500, -1);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_evict_race_read(input int cycles);
  line_addr_t pool[$];
  set_pool(pool, 1, 13, 18);
  random_traffic(0, 0, REQUESTERS, pool, 500, 0, -1);
  repeat (cycles) @(posedge clk);
endtask

// Socket 0 gets no SNP credits from its fabric, and its reads of fresh remote
// lines must still complete. Each line is read once, because a second read of
// a line that socket 0 owns needs a snoop there.
task automatic test_class_out_of_credit(input int cycles);
  line_addr_t pool[$];
  longint done_before;
  longint done;
  fabric[0].egress_hold[CLASS_SNP] = 1;
  fabric[1].egress_hold[CLASS_WB] = 1;
  for (int a = 0; a < REQUESTERS; a++) begin
    pool.delete();
    for (int k = 0; k < 1024; k++) pool.push_back(home_line(1, 4096 + a * 1024 + k));
    agent(0, a).pool = pool;
    agent(0, a).sequential = 1;
    agent(0, a).issue_pm = 500;
    agent(0, a).store_pm = 0;
    agent(0, a).budget = 1000;
  end
  done_before = 0;
  for (int a = 0; a < REQUESTERS; a++) done_before += agent(0, a).misses_done;
  repeat (cycles) @(posedge clk);
  done = -done_before;
  for (int a = 0; a < REQUESTERS; a++) done += agent(0, a).misses_done;
  $display("class_out_of_credit: %0d remote reads completed with the SNP and WB classes held", done);
  if (done < 16 * 20) tb_error("remote reads stalled while one class was out of credit");
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "reads with held classes");
  fabric[0].egress_hold[CLASS_SNP] = 0;
  fabric[1].egress_hold[CLASS_WB] = 0;
  test_random_mix(cycles);
endtask

task automatic test_platform_reset_traffic(input int cycles);
  longint errors[SOCKETS];
  int stall_saved[SOCKETS];
  begin
    line_addr_t pool[$];
    mix_pool(pool, 24);
    random_traffic(0, 0, REQUESTERS, pool, 300, 300, -1);
    random_traffic(1, 0, REQUESTERS, pool, 300, 300, -1);
  end
  repeat (cycles) @(posedge clk);

  // The address map is not programmed yet, so the first request of each
  // socket, sent as soon as its credit allows, must end with an error. It is
  // timed against its credit, so the fabric stalls nothing until it is sent.
  read_at_release = 1;
  for (int s = 0; s < SOCKETS; s++) stall_saved[s] = fabric[s].stall_pm;
  for (int s = 0; s < SOCKETS; s++) fabric[s].stall_pm = 0;
  do_reset(1, 20);
  for (int s = 0; s < SOCKETS; s++) begin
    errors[s] = agent(s, 0).error_done;
    script(s, 0, 0, unmapped_line(10 + s));
    script(s, 1, 1, home_line(s, 2000));
  end
  wait (release_done[0] && release_done[1]);
  for (int s = 0; s < SOCKETS; s++)
    if (release_data[s] !== ID_VALUE)
      tb_error($sformatf("socket %0d: ID read across the reset release gave %h", s, release_data[s]));
  run_script("accesses right after the reset");
  for (int s = 0; s < SOCKETS; s++) fabric[s].stall_pm = stall_saved[s];
  for (int s = 0; s < SOCKETS; s++) begin
    check_first_cycles(s, "the platform reset", 0);
    if (agent(s, 0).error_done != errors[s] + 1)
      tb_error($sformatf("agent %0d/0: the request before the map was programmed did not end with an error", s));
  end
  bring_up();
  test_random_mix(cycles);
endtask

// TARGETS
// Socket 0 reads distinct lines homed at socket 1 as fast as it can. Data
// flows from socket 1 to socket 0.
function automatic void saturating_reads(bit evicting, int budget);
  line_addr_t pool[$];
  int k;
  for (int a = 0; a < REQUESTERS; a++) begin
    pool.delete();
    for (int j = 0; j < 4096; j++) begin
      k = j * REQUESTERS + a;
      if (evicting) pool.push_back(set_line(1, k % 64, k / 64));
      else pool.push_back(home_line(1, 65536 + k));
    end
    agent(0, a).pool = pool;
    agent(0, a).sequential = 1;
    agent(0, a).cursor = 0;
    agent(0, a).issue_pm = 1000;
    agent(0, a).store_pm = 0;
    agent(0, a).max_out = 8;
    agent(0, a).capacity = 16;  // more lines than misses, so a full agent still issues
    agent(0, a).budget = budget;
  end
endfunction

localparam int Window = 20000;

// The fresh window starts after the first 64 data flits. The evicting window
// starts once every read of an interval costs a back-invalidation.
task automatic measure_efficiency(input string name, input bit evicting);
  longint data0;
  longint slots0;
  longint bi0;
  longint source0[6];
  real efficiency;
  int waited;
  waited = 0;
  while (u_mon10.data_first < 64) begin
    @(posedge clk);
    if (++waited > tb_cfg::drain_limit) $fatal(1, "%s: fewer than 64 data flits after %0d cycles", name, waited);
  end
  if (evicting) begin
    do begin
      data0 = u_mon10.data_first;
      bi0 = u_mon10.back_invalidations;
      repeat (1000) @(posedge clk);
      waited += 1000;
      if (waited > tb_cfg::drain_limit) $fatal(1, "%s: filter not evicting after %0d cycles", name, waited);
    end while (2 * (u_mon10.back_invalidations - bi0) < u_mon10.data_first - data0);
    $display("%s: evicting steady state from cycle %0d", name, tb_cfg::now);
  end
  data0 = u_mon10.data_first;
  slots0 = u_mon10.slots;
  bi0 = u_mon10.back_invalidations;
  source0 = '{fabric[1].dat_offered, fabric[1].dat_no_credit, fabric[1].dat_held, fabric[1].dat_empty,
              fabric[0].req_pending, fabric[1].dat_starved};
  repeat (Window) @(posedge clk);
  show_source(name, source0);
  efficiency = 100.0 * real'(u_mon10.data_first - data0) / real'(u_mon10.slots - slots0);
  $display("%s: link slot efficiency %0.2f %% over %0d slots (%0d first-time data flits, %0d back-invalidations, PHY latency %0d)",
           name, efficiency, u_mon10.slots - slots0, u_mon10.data_first - data0, u_mon10.back_invalidations - bi0,
           tb_phy_cfg::latency);
  if (efficiency < 85.0) tb_error($sformatf("%s: link slot efficiency %0.2f %% is below the 85 %% target", name, efficiency));
endtask

// The home socket's models must offer the bridge at least a line every two
// cycles, one beat per cycle, for the link to be the bottleneck. The DAT
// channel of socket 1 toward its bridge is sampled in every cycle of the
// window, and so are the requests waiting at socket 0.
task automatic show_source(input string name, input longint start[6]);
  longint starved;
  longint offered;
  longint no_credit;
  longint held;
  longint empty;
  longint requests;
  offered = fabric[1].dat_offered - start[0];
  no_credit = fabric[1].dat_no_credit - start[1];
  held = fabric[1].dat_held - start[2];
  empty = fabric[1].dat_empty - start[3];
  requests = fabric[0].req_pending - start[4];
  starved = fabric[1].dat_starved - start[5];
  $display("%s: home DAT source %0.3f beats offered per cycle, %0d cycles waiting for a bridge credit, %0d held by the testbench, %0d with no beat pending (%0d of them with a credit free), over %0d cycles",
           name, real'(offered) / real'(Window), no_credit, held, empty, starved, offered + no_credit + held + empty);
  $display("%s: requester socket had %0.2f of its %0d requesters waiting for a request credit per cycle", name,
           real'(requests) / real'(Window), REQUESTERS);
  // Cycles without a pending beat are reported, not failed. In the evicting
  // state and at the longest PHY the home agent's requests arrive at the rate
  // the bridges carry lines, so it idles by design, and eff_fresh shows that
  // the models offer one beat per cycle when the bridges allow it.
  if (held != 0) tb_error($sformatf("%s: the testbench held home data in %0d cycles", name, held));
endtask

task automatic test_skew(input int reads);
  longint start;
  longint finish[REQUESTERS];
  longint longest;
  longint shortest;
  real skew;
  saturating_reads(0, reads);
  start = tb_cfg::now;
  wait_idle(tb_cfg::drain_limit, "skew run");
  longest = 0;
  shortest = 64'h7FFF_FFFF_FFFF;
  for (int a = 0; a < REQUESTERS; a++) begin
    finish[a] = agent(0, a).last_done - start;
    if (agent(0, a).misses_done != reads) tb_error($sformatf("agent 0/%0d did %0d reads, expected %0d", a, agent(0, a).misses_done, reads));
    if (finish[a] > longest) longest = finish[a];
    if (finish[a] < shortest) shortest = finish[a];
  end
  skew = real'(longest - shortest) / real'(longest);
  $display("skew_16: execution skew %0.4f (Tmin %0d, Tmax %0d cycles, %0d reads per requester)", skew, shortest, longest,
           reads);
  if (skew > 0.02) tb_error($sformatf("skew_16: execution skew %0.4f is above the 0.02 target", skew));
endtask

// The monitor's CRC must give the worked values of the specification.
function automatic void crc_self_test();
  logic [FLIT_W-1:0] flit;
  flit = '0;
  if (tb_crc16('0) != 16'h8135) $fatal(1, "monitor CRC of zero bits is %h", tb_crc16('0));
  flit = 304'h4BE00000FE000000000000000000000000000000000000000000000000000000000000000000;
  if (tb_crc16(flit[CRC_MSG_W-1:0]) != flit[FLIT_W-1-:CRC_W]) $fatal(1, "monitor CRC fails on the idle flit example");
  flit = 304'hBC4E418B06161F1E1D1C1B1A191817161514131211100F0E0D0C0B0A09080706050403020100;
  if (tb_crc16(flit[CRC_MSG_W-1:0]) != flit[FLIT_W-1-:CRC_W]) $fatal(1, "monitor CRC fails on the data flit example");
endfunction

// READ LATENCY
// Port monitor for one line at R: the cycle its RdShared is offered at the
// fabric port and the cycle of its last Data beat to the requester.
line_addr_t latency_line = '1;
longint latency_offered;
longint latency_done;
int latency_beats;

always @(posedge clk) begin
  fab_req_t req;
  fab_dat_t dat;
  req = fab_req_t'(req_in[0]);
  dat = fab_dat_t'(dat_out[0]);
  if (rst_n && req_in_valid[0] === 1'b1 && req.addr == latency_line && req.op == FREQ_RD_SHARED) begin
    latency_offered <= cycles_out_of_reset;
    latency_beats <= 0;
    latency_done <= -1;
  end
  if (rst_n && dat_out_valid[0] === 1'b1 && dat.addr == latency_line && dat.op == FDAT_DATA) begin
    latency_beats <= latency_beats + 1;
    if (latency_beats == BEATS_PER_LINE - 1) latency_done <= cycles_out_of_reset;
  end
end

task automatic read_latency(input int a, input line_addr_t line, output longint cycles);
  latency_line = line;
  latency_done = -1;
  script(0, a, 0, line);
  run_script("latency read");
  repeat (2) @(posedge clk);
  if (latency_done < 0) $fatal(1, "latency read of line %h: no Data seen at the fabric port", line);
  cycles = latency_done - latency_offered;
endtask

// The hit line is recorded with R as a sharer only, so the self-snoop is
// answered from the filter without a link snoop. The allocation line has
// never been read.
task automatic test_lat_read();
  line_addr_t hit_line;
  longint hit;
  longint allocation;
  int snoops;
  hit_line = home_line(1, 23000);
  script(0, 0, 0, hit_line);
  run_script("first reader");
  script(0, 1, 0, hit_line);
  run_script("second reader");
  expect_state(0, 0, hit_line, ST_S);
  repeat (200) @(posedge clk);
  snoops = fabric[0].bridge_snoops_of(hit_line);
  read_latency(2, hit_line, hit);
  expect_state(0, 2, hit_line, ST_S);
  if (fabric[0].bridge_snoops_of(hit_line) != snoops) tb_error("lat_read: the read of a shared line snooped socket 0");
  repeat (200) @(posedge clk);
  read_latency(3, home_line(1, 23001), allocation);
  $display("lat_read: filter hit %0d cycles, filter allocation %0d cycles", hit, allocation);
  if (hit > tb_cfg::request_bound || allocation > tb_cfg::request_bound)
    tb_error($sformatf("lat_read: a read took longer than the completion bound of %0d cycles", tb_cfg::request_bound));
endtask

// The same reads with the link kept active (CTRL.pm_enable cleared on both
// sockets), so no read waits for a PHY exit.
task automatic test_lat_read_active();
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h014, 32'h0);
  test_lat_read();
endtask

// WRITE-HEAVY TRAFFIC
// Small caches and mostly stores, so most misses evict a dirty line and the
// writebacks cross snoops of the same lines from both sockets.
task automatic test_random_writeback(input int cycles);
  line_addr_t pool[$];
  mix_pool(pool, 32);
  for (int k = 0; k < 32; k++) pool.push_back(set_line(1, 21, k));
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++) agent(s, a).capacity = 2;
  random_phase(pool, pool, 300, 800, cycles);
  for (int s = 0; s < SOCKETS; s++)
    if (fabric[s].home.wbs_done == 0) tb_error($sformatf("home %0d: no writeback data reached memory", s));
endtask

`include "tb_sys_model_tests.svh"

// TEST SELECTION
// Every test body runs in an initial process of its own, started once bring-up
// is over. Verilator inlines every task into the process that calls it, and
// one process per test keeps the generated C++ in pieces that compile in
// parallel.
string test_name;
int test_cycles;
bit test_go = 0;
int test_claims = 0;
bit test_body_done = 0;

`define SYS_TESTS(NAMES, BODY) \
  initial begin \
    wait (test_go); \
    if (test_name inside NAMES) begin \
      test_claims++; \
      BODY; \
      test_body_done = 1; \
    end \
  end

`define SYS_TEST(NAME, BODY) `SYS_TESTS({NAME}, BODY)

initial begin
  int seed;
  int backpressure;
  ref_model = new();
  for (int s = 0; s < SOCKETS; s++) fabric[s] = new(s, ref_model);
  if (!$value$plusargs("test=%s", test_name)) test_name = "random_mix";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("cycles=%d", test_cycles)) test_cycles = 20000;
  if ($value$plusargs("phy_latency=%d", tb_phy_cfg::latency)) ;
  if ($value$plusargs("error_ppm=%d", tb_phy_cfg::error_ppm)) ;
  if ($value$plusargs("verbose=%d", tb_cfg::verbose)) ;
  if ($value$plusargs("max_errors=%d", tb_cfg::max_errors)) ;
  if ($value$plusargs("trace_line=%h", tb_cfg::trace_line)) ;
  if ($value$plusargs("flit_trace=%d", flit_trace)) ;
  if ($value$plusargs("link_up_delay=%d", link_up_delay)) ;
  if ($value$plusargs("phy_noise=%d", noise_pm)) ;
  if (tb_phy_cfg::latency < 2 || tb_phy_cfg::latency > PHY_LATENCY_MAX) $fatal(1, "PHY latency out of range");
  tb_rng::seed(longint'(seed));
  noise_state ^= longint'(seed) * 64'h9E37_79B9_7F4A_7C15;
  default_map();
  if ($value$plusargs("quantum=%d", quantum)) ;
  if ($value$plusargs("backpressure=%d", backpressure))
    for (int s = 0; s < SOCKETS; s++) fabric[s].stall_pm = backpressure;

  // completion bound, REPLAY_LIMIT resends per flit in runs with bit errors
  tb_footprint::start(SOCKETS, tb_phy_cfg::latency, tb_phy_cfg::error_ppm != 0 ? 8 : 0);
  // The bound checkers are switched off only to measure a figure past an
  // RTL assertion, and such a run never passes.
  if ($test$plusargs("rtl_asserts_off")) begin
    checkers_off = 1;
    $assertoff;
  end
  crc_self_test();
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

`SYS_TEST("rd_shared_remote", test_rd_shared_remote())
`SYS_TEST("rd_own_remote", test_rd_own_remote())
`SYS_TEST("upgrade_remote", test_upgrade_remote())
`SYS_TEST("wb_remote", test_wb_remote())
`SYS_TEST("dr6_owner_writeback", test_dr6_owner_writeback())
`SYS_TEST("home_snoop_remote_owner", test_home_snoop_remote_owner())
`SYS_TEST("err_unmapped", test_err_unmapped())
`SYS_TEST("same_line_burst", test_same_line_burst())
`SYS_TEST("dr1_retire_same_cycle", test_dr1(-4, 4))
`SYS_TEST("dr1_retire_cycle_before", test_dr1(-12, -3))
`SYS_TEST("dr2_pin_inflight", test_dr2_pin_inflight(test_cycles))
`SYS_TEST("dr7_evict_stress", test_dr7_evict_stress(test_cycles))
`SYS_TEST("dr8_wb_cross_snoop", test_dr8_wb_cross_snoop(test_cycles))
`SYS_TEST("evict_vs_wb", test_evict_vs_wb(test_cycles))
`SYS_TEST("filter_stale_tag", test_filter_stale_tag(test_cycles))
`SYS_TEST("wb_pull", test_wb_pull())
`SYS_TEST("snoop_cross_upgrade", test_snoop_cross_upgrade(test_cycles))
`SYS_TEST("evict_race_read", test_evict_race_read(test_cycles))
`SYS_TEST("class_out_of_credit", test_class_out_of_credit(test_cycles))
`SYS_TESTS({"random_bit_errors", "random_bit_errors_500004", "random_bit_errors_500005"}, test_random_mix(test_cycles))
`SYS_TESTS({"platform_reset_traffic", "platform_reset_traffic_500028", "platform_reset_traffic_710006"},
          test_platform_reset_traffic(test_cycles))
`SYS_TESTS({"random_mix", "random_mix_101", "random_mix_202", "random_mix_303", "random_mix_404", "random_mix_505",
            "random_mix_606", "random_mix_500002", "random_mix_500023", "random_mix_500024"}, test_random_mix(test_cycles))
`SYS_TEST("random_writeback", test_random_writeback(test_cycles))
`SYS_TEST("pm_wake", test_pm_wake())
`SYS_TEST("pm_residency", test_pm_residency())
`SYS_TEST("pm_random", test_pm_random(test_cycles))
`SYS_TEST("replay_sleep_entry", test_replay_sleep_entry())
`SYS_TEST("pm_handshake_crc", test_pm_handshake_crc())
`SYS_TEST("lost_last_flit", test_lost_last_flit())
`SYS_TESTS({"reset_bridge_alone", "reset_bridge_alone_6", "reset_bridge_alone_8", "reset_bridge_alone_101"},
          test_reset_bridge_alone(1, test_cycles))
`SYS_TESTS({"reset_bridge_alone_0", "reset_bridge_alone_0_500009"}, test_reset_bridge_alone(0, test_cycles))
`SYS_TEST("link_down_drain", test_link_down_drain(test_cycles))
`SYS_TEST("link_down_send_full", test_link_down_send_full(test_cycles))
`SYS_TEST("replay_limit_fatal", test_replay_limit_fatal(test_cycles))
`SYS_TEST("regs", test_regs())
`SYS_TEST("retention_wake", test_retention_wake())
`SYS_TEST("split_mix", test_split_mix(test_cycles))
`SYS_TEST("split_mix_reset", test_split_mix_reset(test_cycles))
`SYS_TESTS({"eff_fresh", "eff_max_latency"}, begin saturating_reads(0, -1); measure_efficiency(test_name, 0); end)
`SYS_TEST("eff_evicting", begin saturating_reads(1, -1); measure_efficiency(test_name, 1); end)
`SYS_TEST("skew_16", test_skew(100))
`SYS_TEST("lat_read", test_lat_read())
`SYS_TEST("lat_read_active", test_lat_read_active())
`SYS_TEST("model_compack_before_move", test_model_compack_before_move())
`SYS_TEST("model_snoop_misses_queued_wb", test_model_snoop_misses_queued_wb())
`SYS_TEST("model_xsnp_write_after_answer", test_model_xsnp_write_after_answer())
`SYS_TEST("model_victim_before_lookup", test_model_victim_before_lookup())
`SYS_TEST("model_self_snoop_own_eviction", test_model_self_snoop_own_eviction())
`SYS_TEST("model_owed_cancel_held", test_model_owed_cancel_held())
