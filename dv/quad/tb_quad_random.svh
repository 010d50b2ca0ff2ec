// RANDOM TRAFFIC
// Every socket's 16 agents share one pool: lines homed on all four sockets,
// and lines of one filter set per home, so that the sets evict.
function automatic void mix_pool(output line_addr_t pool[$], input int per_home, input int per_set);
  pool.delete();
  for (int h = 0; h < SOCKETS; h++) begin
    for (int k = 0; k < per_home; k++) pool.push_back(shared_line(h, k));
    for (int k = 0; k < per_set; k++) pool.push_back(set_line(h, 40 + h, k));
  end
endfunction

task automatic random_phase(input line_addr_t pool[$], input int issue_pm, input int store_pm, input int cycles);
  for (int s = 0; s < SOCKETS; s++) random_traffic(s, 0, REQUESTERS, pool, issue_pm, store_pm, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "random phase");
endtask

task automatic test_random_mix(input int cycles);
  line_addr_t pool[$];
  mix_pool(pool, 16, 20);
  random_phase(pool, 100, 300, cycles);
endtask

// Small caches and mostly stores, so most misses evict a dirty line.
task automatic test_random_writeback(input int cycles);
  line_addr_t pool[$];
  mix_pool(pool, 16, 20);
  for (int s = 0; s < SOCKETS; s++)
    for (int a = 0; a < REQUESTERS; a++) agent(s, a).capacity = 2;
  random_phase(pool, 100, 800, cycles);
  for (int s = 0; s < SOCKETS; s++)
    if (fabric[s].home.wbs_done == 0) tb_error($sformatf("home %0d: no writeback data reached memory", s));
endtask

// Platform resets land in the middle of traffic. Each one clears the models
// and the reference model, and the map is programmed again.
task automatic test_random_reset(input int cycles);
  line_addr_t pool[$];
  mix_pool(pool, 16, 20);
  for (int phase = 0; phase < 3; phase++) begin
    for (int s = 0; s < SOCKETS; s++) random_traffic(s, 0, REQUESTERS, pool, 100, 300, -1);
    repeat (cycles / 3) @(posedge clk);
    $display("[%0d] random_reset: platform reset %0d in traffic", tb_cfg::now, phase + 1);
    do_reset(1, 20);
    bring_up();
  end
  random_phase(pool, 100, 300, cycles / 3);
endtask

// Bursts of traffic among a random group of sockets, each followed by a
// short idle gap or by one past the idle time and entry time of sleep. Lines
// come only from homes in the group, so the links outside it idle through the
// burst. Every link must be asleep at the end of each long gap.
localparam int LongGap = 3000;  // SLEEP_IDLE, standby exit, two handshake resends, sleep entry and a margin

task automatic test_random_power(input int cycles);
  line_addr_t pool[$];
  longint stop_at;
  longint entries;
  int group;
  int bursts;
  int long_gaps;
  entries = 0;
  for (int p = 0; p < PAIRS; p++) entries -= pair_sleep_entries[p];
  stop_at = tb_cfg::now + cycles;
  bursts = 0;
  long_gaps = 0;
  while (tb_cfg::now < stop_at) begin
    group = 1 + tb_rng::below(15);
    pool.delete();
    for (int h = 0; h < SOCKETS; h++)
      if (group[h]) begin
        for (int k = 0; k < 16; k++) pool.push_back(shared_line(h, k));
        for (int k = 0; k < 8; k++) pool.push_back(set_line(h, 40 + h, k));
      end
    for (int s = 0; s < SOCKETS; s++)
      if (group[s]) random_traffic(s, 0, REQUESTERS, pool, 20 + tb_rng::below(200), 300, -1);
    repeat (100 + tb_rng::below(900)) @(posedge clk);
    stop_traffic();
    wait_idle(tb_cfg::drain_limit, "traffic burst");
    bursts++;
    if (tb_rng::chance(500)) begin
      repeat (tb_rng::below(300)) @(posedge clk);
    end else begin
      repeat (LongGap + tb_rng::below(1000)) @(posedge clk);
      @(negedge clk);
      long_gaps++;
      for (int p = 0; p < PAIRS; p++)
        if (pair_state[p] != PM_SLEEP)
          tb_error($sformatf("random_power: link %0d-%0d in power state %0d after an idle gap of at least %0d cycles, expected sleep",
                             pair_low(p), pair_high(p), pair_state[p], LongGap));
    end
  end
  for (int p = 0; p < PAIRS; p++) entries += pair_sleep_entries[p];
  $display("random_power: %0d bursts, %0d long gaps in %0d cycles, %0d sleep entries over the six links", bursts, long_gaps,
           cycles, entries);
  if (long_gaps == 0) tb_error("random_power: no long idle gap, run it with more cycles");
endtask
