// ALLOCATION BYPASS AND THE COMPACK TABLE MOVE
// Counterexample model_move_bypass of the document Protocol models. Sockets
// 1, 2 and 3 read one line of home 0. Socket 1's read owns the inbound entry
// and socket 2's parks behind it, while socket 3's read is swept one cycle at
// a time across the cycle in which the owner moves into the CompAck table.
// The move is not visible at the ports. It comes right before the first data
// flit of the owner's grant, so the sweep is measured against that flit.
// Flits leave on two-cycle slots, so the second pass gives socket 3's
// direction one more cycle of latency to reach the odd offsets. Power states
// are off, so that no link wakes during a round.
localparam int BypassWindow = 6;  // offsets from -6 to +6 must all be reached
localparam int BypassRounds = 100;  // per pass

task automatic set_pm_enable(input bit enable);
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h014, 32'(enable));
endtask

task automatic test_model_move_bypass();
  line_addr_t line;
  longint start;
  longint data_cycle;
  longint arrival;
  int latency;
  int offset;
  int k;
  int a;
  int sent[SOCKETS];
  int reached[int];
  string text;
  fixed_agent_delays();
  for (int pass = 0; pass < 2; pass++) begin
    latency = tb_phy_cfg::latency + pass;
    if (pass == 1) begin
      phy_latency_set[3][link_to(3, 0)] = latency;
      do_reset(1, 20);
      bring_up();
    end
    set_pm_enable(0);
    text = "";
    for (int round = 0; round < BypassRounds; round++) begin
      line = home_line(0, 17000 + pass * BypassRounds + round);
      a = round % REQUESTERS;
      header_log.delete();
      header_log_on = 1;
      start = tb_cfg::now;
      fork
        script(1, a, 0, line);
        begin
          repeat (2) @(posedge clk);
          script(2, a, 0, line);
        end
        begin
          repeat (3 + round) @(posedge clk);
          script(3, a, round % 2, line);
        end
      join
      run_script("three reads of one line");
      header_log_on = 0;

      k = find_data(0, 1, start);
      if (k < 0) $fatal(1, "model_move_bypass: no data flit from home 0 to socket 1 for line %h", line);
      data_cycle = header_log[k].cycle;
      k = find_header(3, 0, VC_REQ, line, start);
      if (k < 0) $fatal(1, "model_move_bypass: no request of line %h from socket 3", line);
      arrival = header_log[k].cycle + latency;
      offset = int'(arrival - data_cycle);
      if (reached.exists(offset)) reached[offset]++;
      else reached[offset] = 1;
      text = {text, $sformatf(" %0d", offset)};

      foreach (sent[s]) sent[s] = 0;
      foreach (header_log[n])
        if (!header_log[n].data && header_log[n].to == 0 && header_log[n].header.vc == VC_REQ && header_log[n].header.addr == line)
          sent[header_log[n].from]++;
      for (int s = 1; s < SOCKETS; s++)
        if (sent[s] != 1) tb_error($sformatf("line %h: socket %0d sent %0d REQ headers, expected one", line, s, sent[s]));
      if (home_requests_of(0, line) != 3)
        tb_error($sformatf("line %h: home agent 0 got %0d proxy requests, expected 3", line, home_requests_of(0, line)));
      if (round % 2 == 0) begin
        for (int s = 1; s < SOCKETS; s++) expect_socket(s, line, ST_S);
      end else begin
        expect_socket(1, line, ST_I);
        expect_socket(2, line, ST_I);
        expect_state(3, a, line, ST_M);
      end
    end
    $display("model_move_bypass: pass %0d, offsets of the third request from the owner's first data flit by round:%s", pass,
             text);
    set_pm_enable(1);
  end
  random_agent_delays();
  header_log.delete();

  for (int o = -BypassWindow; o <= BypassWindow; o++)
    if (!reached.exists(o)) tb_error($sformatf("model_move_bypass: offset %0d never reached, sequence not covered", o));
endtask
