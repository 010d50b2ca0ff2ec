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
