// BRIDGE-ONLY RESET
// The platform side of the reset, as the socket's agents must do it before
// the bridge leaves reset: credits toward the bridge restart, open
// transactions with the bridge end, home snoops of the bridge count as
// poisoned answers and the lines its proxy requests locked are released.
// Called every cycle of the reset, because a proxy read that is waiting for
// its snoop answers is released only once the answers are in.
function automatic bit queued_request(int s, int a, int txn, bit writeback);
  fab_req_t queue[$];
  queue = fabric[s].req_queue[a];
  foreach (queue[k]) if (int'(queue[k].txn) == txn && (queue[k].op == FREQ_WB) == writeback) return 1;
  return 0;
endfunction

function automatic bit homed_here(int s, line_addr_t line);
  socket_t home;
  return tb_decode(line, home) && int'(home) == s;
endfunction

function automatic bit end_bridge_transactions(int s);
  tb_fabric f;
  int keys[$];
  bit open;
  f = fabric[s];
  for (int a = 0; a < REQUESTERS; a++) f.req_credit[a] = 0;
  f.snp_credit = 0;
  f.rsp_credit = 0;
  f.dat_credit = 0;
  for (int c = 0; c < CLASSES; c++) begin
    f.egress_owed[c] = f.egress_limit[c];
    f.egress_held[c] = 0;
    f.egress_hold[c] = 1;
  end
  f.rsp_queue.delete();
  f.dat_queue.delete();
  f.rsp_answers.delete();
  f.dat_answers.delete();
  f.dat_from_answers = 0;
  f.snp_queue.delete();

  // home snoops
  foreach (f.combine[key])
    if (!f.combine[key].to_bridge && !f.combine[key].bridge_answered &&
        (f.combine[key].snp.req_node != NODE_BRIDGE || f.combine[key].snp.self_snoop))
      keys.push_back(key);
  foreach (keys[k]) begin
    f.combine[keys[k]].bridge_answered = 1;
    f.snoop_answer(keys[k], 0, '0, 0, 1);
  end

  // proxy requests at the home agent
  keys.delete();
  foreach (f.home.ctx[tag]) if (f.home.ctx[tag].from_bridge && f.home.ctx[tag].phase != HOME_SNOOP) keys.push_back(tag);
  foreach (keys[k]) f.home.release_line(keys[k]);
  begin
    tb_home_req_t waiting[$];
    tb_home_go_t goes[$];
    foreach (f.home.waiting[k]) if (!f.home.waiting[k].from_bridge) waiting.push_back(f.home.waiting[k]);
    foreach (f.home.goes[k]) if (f.home.goes[k].rsp.dst != NODE_BRIDGE) goes.push_back(f.home.goes[k]);
    f.home.waiting = waiting;
    f.home.goes = goes;
  end

  // caching agents
  for (int a = 0; a < REQUESTERS; a++) begin
    tb_cache_agent ca;
    tb_rsp_job_t acks[$];
    line_addr_t lines[$];
    ca = f.agent[a];
    keys.delete();
    foreach (ca.miss[txn]) if (!homed_here(s, ca.miss[txn].line) && !queued_request(s, a, txn, 0)) keys.push_back(txn);
    foreach (keys[k]) ca.finish(keys[k], 1, "bridge reset");
    foreach (ca.wb[line]) if (!homed_here(s, line) && !queued_request(s, a, int'(ca.wb[line].txn), 1)) lines.push_back(line);
    foreach (lines[k]) begin
      ca.wb_by_txn.delete(int'(ca.wb[lines[k]].txn));
      ca.wb.delete(lines[k]);
      ref_model.set_state(lines[k], ca.who, ST_I);
    end
    foreach (ca.acks[k]) if (ca.acks[k].rsp.dst != NODE_BRIDGE) acks.push_back(ca.acks[k]);
    ca.acks = acks;
  end

  open = 0;
  foreach (f.home.ctx[tag]) if (f.home.ctx[tag].from_bridge) open = 1;
  foreach (f.combine[key]) if (f.combine[key].to_bridge) open = 1;
  return open;
endfunction
