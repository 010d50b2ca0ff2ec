// PLATFORM RESET IN TRAFFIC
// A platform reset lands in the middle of random traffic, and accesses are
// made as early as the ports allow after it. Cycle 1 is the first cycle whose
// closing edge sees rst_n high. The APB access of one socket has its setup
// phase in the last reset cycle, so its access phase is cycle 1 and it must
// complete in cycle 2. A fabric request of every socket waits in its queue
// from cycle 1 and is offered in the cycle after the first REQ credit.
int cycle_after_reset = 0;  // cycle number after the last reset, 0 in reset
int apb_access_cycle[SOCKETS];  // first access phase after reset
int apb_ready_cycle[SOCKETS];  // its PREADY
int first_credit_cycle[SOCKETS];  // first REQ credit pulse to requester 0
int first_request_cycle[SOCKETS];  // first request offered to the bridge

always @(posedge clk) begin
  if (!rst_n) begin
    cycle_after_reset <= 0;
    for (int s = 0; s < SOCKETS; s++) begin
      apb_access_cycle[s] <= 0;
      apb_ready_cycle[s] <= 0;
      first_credit_cycle[s] <= 0;
      first_request_cycle[s] <= 0;
    end
  end else begin
    cycle_after_reset <= cycle_after_reset + 1;
    for (int s = 0; s < SOCKETS; s++) begin
      if (apb_access_cycle[s] == 0 && psel[s] && penable[s]) apb_access_cycle[s] <= cycle_after_reset + 1;
      if (apb_ready_cycle[s] == 0 && psel[s] && penable[s] && pready[s] === 1'b1) apb_ready_cycle[s] <= cycle_after_reset + 1;
      if (first_credit_cycle[s] == 0 && req_in_credit[s][0] === 1'b1) first_credit_cycle[s] <= cycle_after_reset + 1;
      if (first_request_cycle[s] == 0 && req_in_valid[s] === 1'b1) first_request_cycle[s] <= cycle_after_reset + 1;
    end
  end
end

// APB read whose setup phase is the last reset cycle of do_reset, started
// together with it.
task automatic apb_read_at_reset_end(input int s, input int cycles, output logic [31:0] value);
  repeat (cycles - 1) @(posedge clk);
  psel[s] <= 1;
  penable[s] <= 0;
  pwrite[s] <= 0;
  paddr[s] <= 12'h010;
  @(posedge clk);
  penable[s] <= 1;
  do @(posedge clk); while (pready[s] !== 1'b1);
  value = prdata[s];
  psel[s] <= 0;
  penable[s] <= 0;
endtask

task automatic test_reset_first_cycle(input int cycles);
  line_addr_t pool[$];
  logic [31:0] status;
  int probe;
  longint done_before[SOCKETS];
  mix_pool(pool, 16, 20);
  if (fabric[0].stall_pm != 0) tb_error("reset_first_cycle: backpressure delays the first request, run it without");
  for (int round = 0; round < 4; round++) begin
    probe = round;
    for (int s = 0; s < SOCKETS; s++) random_traffic(s, 0, REQUESTERS, pool, 100, 300, -1);
    repeat (cycles / 4) @(posedge clk);
    $display("[%0d] reset_first_cycle: platform reset %0d in traffic", tb_cfg::now, round + 1);
    fork
      do_reset(1, 20);
      apb_read_at_reset_end(probe, 20, status);
    join
    for (int s = 0; s < SOCKETS; s++) begin
      done_before[s] = agent(s, 0).error_done;
      script(s, 0, 0, unmapped_line(s));
    end
    wait (cycle_after_reset >= 4);
    $display("reset_first_cycle: socket %0d APB access phase in cycle %0d, PREADY in cycle %0d, STATUS %h", probe,
             apb_access_cycle[probe], apb_ready_cycle[probe], status);
    if (apb_access_cycle[probe] != 1 || apb_ready_cycle[probe] != 2)
      tb_error($sformatf("reset_first_cycle: socket %0d APB access phase in cycle %0d and PREADY in cycle %0d, expected 1 and 2",
                         probe, apb_access_cycle[probe], apb_ready_cycle[probe]));
    if (status[1:0] !== 2'b00)
      tb_error($sformatf("reset_first_cycle: socket %0d STATUS %h in cycle 2, expected neither filter_ready nor isolated", probe,
                         status));
    run_script("unmapped reads after the reset");
    for (int s = 0; s < SOCKETS; s++) begin
      $display("reset_first_cycle: socket %0d first REQ credit in cycle %0d, first request offered in cycle %0d", s,
               first_credit_cycle[s], first_request_cycle[s]);
      if (first_credit_cycle[s] == 0 || first_request_cycle[s] != first_credit_cycle[s] + 1)
        tb_error($sformatf("reset_first_cycle: socket %0d request not offered in the cycle after its first credit, precondition not reached",
                           s));
      if (agent(s, 0).error_done != done_before[s] + 1)
        tb_error($sformatf("reset_first_cycle: socket %0d unmapped read after the reset did not end with an error", s));
    end
    bring_up();
  end
  random_phase(pool, 100, 300, cycles / 4);
endtask
