typedef class tb_fabric;

typedef struct {
  fab_req_op_e op;
  line_addr_t line;
  longint issued;
  bit store;
  logic [1:0] beats;
  line_data_t data;
  bit expect_error;
} tb_miss_t;

typedef struct {
  line_addr_t line;
  line_data_t data;
  moesi_e state;
  logic [7:0] txn;
  longint issued;
  bit go;  // WbGo received
  node_t go_src;
  logic [7:0] go_tag;
  longint send_at;
  bit taken;  // a snoop took the data before it was sent
} tb_wb_t;

typedef struct {
  fab_snp_t snp;
  int key;
  longint ready;
} tb_snoop_job_t;

typedef struct {
  fab_rsp_t rsp;
  longint ready;
} tb_rsp_job_t;

typedef struct {
  bit store;
  line_addr_t line;
} tb_op_t;

class tb_cache_agent;
  int socket;
  int id;
  int who;  // holder id in the reference model
  tb_fabric fabric;
  tb_ref_model ref_model;

  int capacity = 4;
  moesi_e state[line_addr_t];
  line_data_t data[line_addr_t];
  tb_miss_t miss[int];  // by txn
  bit busy[line_addr_t];
  tb_wb_t wb[line_addr_t];
  int wb_by_txn[int];
  logic [7:0] next_txn;
  tb_snoop_job_t snoops[$];
  tb_rsp_job_t acks[$];

  // STIMULUS
  line_addr_t pool[$];
  int issue_pm = 0;  // chance per cycle of a new access, per mille
  int store_pm = 300;
  int max_out = 4;
  int budget = 0;  // accesses left, negative for no limit
  bit sequential = 0;  // walk the pool in order instead of at random
  int cursor = 0;
  tb_op_t script[$];
  bit hold_acks = 0;  // CompAcks wait while set
  bit hold_snoops = 0;  // snoop answers wait while set

  // RESULTS
  longint accesses;
  longint misses_done;
  longint error_done;
  longint wbs_done;
  longint last_done;
  longint latency_sum;
  longint latency_max;

  function new(int socket, int id, tb_fabric fabric, tb_ref_model ref_model);
    this.socket = socket;
    this.id = id;
    this.who = socket * REQUESTERS + id;
    this.fabric = fabric;
    this.ref_model = ref_model;
  endfunction

  function void reset();
    foreach (state[line]) ref_model.set_state(line, who, ST_I);
    foreach (wb[line]) ref_model.set_state(line, who, ST_I);
    state.delete();
    data.delete();
    miss.delete();
    busy.delete();
    wb.delete();
    wb_by_txn.delete();
    snoops.delete();
    acks.delete();
    script.delete();
    budget = 0;
    issue_pm = 0;
    hold_acks = 0;
    hold_snoops = 0;
  endfunction

  function bit idle();
    return miss.size() == 0 && wb.size() == 0 && snoops.size() == 0 && acks.size() == 0;
  endfunction

  function moesi_e state_of(line_addr_t line);
    return state.exists(line) ? state[line] : ST_I;
  endfunction

  function void set(line_addr_t line, moesi_e next, line_data_t value);
    if (next == ST_I) begin
      state.delete(line);
      data.delete(line);
    end else begin
      state[line] = next;
      data[line]  = value;
    end
    ref_model.set_state(line, who, next);
  endfunction

  function logic [7:0] take_txn();
    while (miss.exists(int'(next_txn)) || wb_by_txn.exists(int'(next_txn))) next_txn++;
    take_txn = next_txn;
    next_txn++;
  endfunction

  // EVICTION
  // Clean lines leave silently. Dirty lines go to a writeback buffer and stay
  // recorded as holders until their data leaves the agent.
  function bit make_room();
    line_addr_t victims[$];
    line_addr_t victim;
    int pending;
    pending = 0;
    foreach (miss[txn]) if (state_of(miss[txn].line) == ST_I) pending++;
    if (state.size() + pending < capacity) return 1'b1;
    foreach (state[line]) if (!busy.exists(line)) victims.push_back(line);
    if (victims.size() == 0) return 1'b0;
    victim = victims[tb_rng::below(victims.size())];
    if (state[victim] == ST_M || state[victim] == ST_O) begin
      start_writeback(victim);
    end else begin
      set(victim, ST_I, '0);
    end
    return 1'b1;
  endfunction

  function void start_writeback(line_addr_t line);
    tb_wb_t entry;
    fab_req_t req;
    entry.line = line;
    entry.data = data[line];
    entry.state = state[line];
    entry.txn = take_txn();
    entry.issued = tb_cfg::now;
    entry.go = 0;
    entry.taken = 0;
    wb[line] = entry;
    wb_by_txn[int'(entry.txn)] = 1;
    tb_footprint::note(line, who, max_out);
    state.delete(line);
    data.delete(line);
    req = '0;
    req.op = FREQ_WB;
    req.addr = line;
    tb_trace(line, $sformatf("agent %0d/%0d writes back %s data %h", socket, id, tb_state_name(entry.state), entry.data[63:0]));
    req.src = node_t'(id);
    req.txn = tag_t'(entry.txn);
    fabric.ca_request(id, req);
  endfunction

  function void issue(fab_req_op_e op, line_addr_t line, bit store);
    tb_miss_t entry;
    fab_req_t req;
    socket_t home;
    entry.op = op;
    entry.line = line;
    entry.issued = tb_cfg::now;
    entry.store = store;
    entry.beats = 0;
    entry.data = '0;
    entry.expect_error = !tb_decode(line, home);
    req = '0;
    req.op = op;
    req.addr = line;
    req.src = node_t'(id);
    req.txn = tag_t'(take_txn());
    miss[int'(req.txn)] = entry;
    tb_footprint::note(line, who, max_out);
    tb_trace(line, $sformatf("agent %0d/%0d issues %s tag %0d", socket, id, op.name(), req.txn));
    busy[line] = 1;
    fabric.ca_request(id, req);
  endfunction

  // ACCESS
  // Returns 0 when the access cannot start this cycle.
  function bit access(bit store, line_addr_t line);
    moesi_e current;
    if (busy.exists(line) || wb.exists(line)) return 1'b0;
    current = state_of(line);
    if (!store) begin
      if (current != ST_I) begin
        ref_model.read_check(line, data[line], who, "load hit");
        accesses++;
        return 1'b1;
      end
      if (!make_room()) return 1'b0;
      issue(FREQ_RD_SHARED, line, 0);
      return 1'b1;
    end
    if (current == ST_M || current == ST_E) begin
      if (current == ST_E) set(line, ST_M, data[line]);
      data[line] = tb_random_data();
      ref_model.write(line, data[line], who);
      accesses++;
      return 1'b1;
    end
    if (current == ST_S || current == ST_O) begin
      issue(FREQ_UPGRADE, line, 1);
      return 1'b1;
    end
    if (!make_room()) return 1'b0;
    issue(FREQ_RD_OWN, line, 1);
    return 1'b1;
  endfunction

  function void stimulus();
    tb_op_t op;
    line_addr_t line;
    if (script.size() != 0) begin
      if (miss.size() < max_out && access(script[0].store, script[0].line)) void'(script.pop_front());
      return;
    end
    if (budget == 0 || issue_pm == 0 || pool.size() == 0 || miss.size() >= max_out) return;
    if (!tb_rng::chance(issue_pm)) return;
    if (sequential) begin
      line = pool[cursor % pool.size()];
    end else begin
      line = pool[tb_rng::below(pool.size())];
    end
    if (access(tb_rng::chance(store_pm), line)) begin
      cursor++;
      if (budget > 0) budget--;
    end
  endfunction

  // SNOOPS
  function void push_snoop(fab_snp_t snp, int key);
    tb_snoop_job_t job;
    job.snp = snp;
    job.key = key;
    job.ready = tb_cfg::now + 1 + tb_rng::below(tb_cfg::snoop_delay_max + 1);
    snoops.push_back(job);
  endfunction

  function void answer_snoop(tb_snoop_job_t job);
    line_addr_t line;
    moesi_e current;
    bit with_data;
    line_data_t value;
    bit keep;
    line = job.snp.addr;
    current = state_of(line);
    with_data = 0;
    value = '0;
    keep = 0;
    if (wb.exists(line) && !wb[line].taken) begin
      with_data = 1;
      value = wb[line].data;
      wb[line].taken = 1;
      ref_model.set_state(line, who, ST_I);
    end else if (job.snp.op == FSNP_SHARED) begin
      case (current)
        ST_M, ST_O: begin
          with_data = 1;
          value = data[line];
          set(line, ST_O, data[line]);
          keep = 1;
        end
        ST_E, ST_S: begin
          set(line, ST_S, data[line]);
          keep = 1;
        end
        default: ;
      endcase
    end else begin
      if (current == ST_M || current == ST_O) begin
        with_data = 1;
        value = data[line];
      end
      if (current != ST_I) set(line, ST_I, '0);
    end
    tb_trace(line, $sformatf("agent %0d/%0d answers %s key %0d: data %0d keep %0d", socket, id, job.snp.op.name(), job.key,
                             with_data, keep));
    fabric.snoop_answer(job.key, with_data, value, keep, 0);
  endfunction

  // GRANTS AND RESPONSES
  function void receive_dat(fab_dat_t dat);
    int txn;
    tb_miss_t entry;
    txn = int'(dat.tag);
    if (dat.op != FDAT_DATA || !miss.exists(txn)) begin
      tb_error($sformatf("agent %0d/%0d: unexpected data op %0d tag %h line %h", socket, id, dat.op,
                         dat.tag, dat.addr));
      return;
    end
    entry = miss[txn];
    if (dat.addr != entry.line)
      tb_error($sformatf("agent %0d/%0d: data for line %h on a request for %h", socket, id, dat.addr,
                         entry.line));
    if (entry.beats[dat.beat])
      tb_error($sformatf("agent %0d/%0d: beat %0d of line %h twice", socket, id, dat.beat, entry.line));
    entry.beats[dat.beat] = 1'b1;
    entry.data[dat.beat*BEAT_W+:BEAT_W] = dat.data;
    miss[txn] = entry;
    if (entry.beats != 2'b11) return;
    tb_trace(entry.line, $sformatf("agent %0d/%0d gets grant %0d data %h", socket, id, dat.state, entry.data[63:0]));
    if (dat.state == GRANT_ERR || dat.poison) begin
      if (dat.state != GRANT_ERR || !dat.poison)
        tb_error($sformatf("agent %0d/%0d: data of line %h with grant %0d and poison %0d", socket, id, entry.line,
                           dat.state, dat.poison));
      finish(txn, 1, $sformatf("Data GRANT_ERR from node %0d", dat.src));
    end else begin
      install(txn, grant_e'(dat.state));
    end

    // Poisoned data is acknowledged too, because its home holds the line until then
    send_ack(dat.src, dat.home_tag, entry.line);
  endfunction

  function void install(int txn, grant_e grant);
    tb_miss_t entry;
    moesi_e next;
    entry = miss[txn];
    ref_model.read_check(entry.line, entry.data, who, "grant");
    case (grant)
      GRANT_S: next = ST_S;
      GRANT_E: next = ST_E;
      default: next = ST_M;
    endcase
    if (entry.op != FREQ_RD_SHARED && next != ST_M)
      tb_error($sformatf("agent %0d/%0d: %s of line %h granted %s", socket, id, entry.op.name(),
                         entry.line, tb_state_name(next)));
    set(entry.line, next, entry.data);
    if (entry.store) begin
      if (next != ST_M) set(entry.line, ST_M, entry.data);
      data[entry.line] = tb_random_data();
      ref_model.write(entry.line, data[entry.line], who);
    end
    finish(txn, 0, "");
  endfunction

  function void finish(int txn, bit error, string how);
    tb_miss_t entry;
    longint latency;
    entry = miss[txn];
    if (error) begin
      error_done++;
      if (!entry.expect_error && !tb_cfg::errors_allowed)
        tb_error($sformatf("agent %0d/%0d: %s of mapped line %h completed with an error (%s)", socket, id,
                           entry.op.name(), entry.line, how));
    end else begin
      if (entry.expect_error)
        tb_error($sformatf("agent %0d/%0d: %s of unmapped line %h completed without error", socket,
                           id, entry.op.name(), entry.line));
      misses_done++;
    end
    latency = tb_cfg::now - entry.issued;
    latency_sum += latency;
    if (latency > latency_max) latency_max = latency;
    accesses++;
    last_done = tb_cfg::now;
    busy.delete(entry.line);
    miss.delete(txn);
  endfunction

  function void send_ack(node_t dst, logic [HOME_TAG_W-1:0] tag, line_addr_t line);
    tb_rsp_job_t job;
    job.rsp = '0;
    job.rsp.op = FRSP_COMP_ACK;
    job.rsp.dst = dst;
    job.rsp.src = node_t'(id);
    job.rsp.tag = tag;
    job.rsp.addr = line;
    job.ready = tb_cfg::now + tb_cfg::ack_delay_min + tb_rng::below(tb_cfg::ack_delay_max - tb_cfg::ack_delay_min + 1);
    acks.push_back(job);
  endfunction

  function void receive_rsp(fab_rsp_t rsp);
    int txn;
    line_addr_t line;
    txn = int'(rsp.tag);
    case (rsp.op)
      FRSP_ERR_COMP: begin
        if (!miss.exists(txn)) tb_error($sformatf("agent %0d/%0d: ErrComp for unknown tag %h", socket, id, rsp.tag));
        else finish(txn, 1, $sformatf("ErrComp from node %0d", rsp.src));
      end
      FRSP_COMP: begin
        if (!miss.exists(txn) || miss[txn].op != FREQ_UPGRADE) begin
          tb_error($sformatf("agent %0d/%0d: Comp for tag %h that is no Upgrade", socket, id, rsp.tag));
        end else begin
          line = miss[txn].line;
          if (state_of(line) != ST_S && state_of(line) != ST_O)
            tb_error($sformatf("agent %0d/%0d: Comp for line %h no longer held", socket, id, line));
          miss[txn].data = data[line];
          install(txn, GRANT_M);
        end
      end
      // WbGo is matched by line, and its tag goes back in the data or cancel.
      FRSP_WB_GO: begin
        if (!wb.exists(rsp.addr) || wb[rsp.addr].go) begin
          tb_error($sformatf("agent %0d/%0d: WbGo for line %h without a writeback", socket, id, rsp.addr));
          return;
        end
        if (rsp.tag != wb[rsp.addr].txn)
          tb_error($sformatf("agent %0d/%0d: WbGo for line %h carries tag %h, the WbReq had txn %h", socket, id, rsp.addr,
                             rsp.tag, wb[rsp.addr].txn));
        wb[rsp.addr].go = 1;
        wb[rsp.addr].go_src = rsp.src;
        wb[rsp.addr].go_tag = rsp.tag;
        wb[rsp.addr].send_at = tb_cfg::now + tb_rng::below(tb_cfg::wb_delay_max + 1);
      end
      default: tb_error($sformatf("agent %0d/%0d: unexpected response op %0d", socket, id, rsp.op));
    endcase
  endfunction

  function void send_writebacks();
    fab_dat_t dat;
    line_addr_t done[$];
    foreach (wb[line]) begin
      if (!wb[line].go || wb[line].send_at > tb_cfg::now) continue;
      dat = '0;
      dat.dst = wb[line].go_src;
      dat.src = node_t'(id);
      dat.tag = wb[line].go_tag;
      dat.addr = line;
      tb_trace(line, $sformatf("agent %0d/%0d sends writeback data, taken %0d", socket, id, wb[line].taken));
      if (wb[line].taken) begin
        dat.op = FDAT_WB_CANCEL;
        fabric.ca_data(dat);
      end else begin
        dat.op = FDAT_WB_DATA;
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          dat.beat = beat[0];
          dat.data = wb[line].data[beat*BEAT_W+:BEAT_W];
          fabric.ca_data(dat);
        end
        ref_model.set_state(line, who, ST_I);
      end
      done.push_back(line);
    end
    foreach (done[k]) begin
      wb_by_txn.delete(int'(wb[done[k]].txn));
      wb.delete(done[k]);
      wbs_done++;
    end
  endfunction

  // CYCLE
  function void tick();
    while (!hold_snoops && snoops.size() != 0 && snoops[0].ready <= tb_cfg::now) answer_snoop(snoops.pop_front());
    while (!hold_acks && acks.size() != 0 && acks[0].ready <= tb_cfg::now) fabric.ca_response(acks.pop_front().rsp);
    send_writebacks();
    stimulus();
    if (tb_cfg::now % 256 == 0) watchdog();
  endfunction

  function void watchdog();
    foreach (miss[txn])
      if (tb_cfg::now - miss[txn].issued > tb_cfg::drain_limit) begin
        tb_fabric::dump_line(miss[txn].line);
        $fatal(1, "[%0d] agent %0d/%0d: %s of line %h (tag %h) issued at %0d not complete after %0d cycles",
               tb_cfg::now, socket, id, miss[txn].op.name(), miss[txn].line, txn, miss[txn].issued,
               tb_cfg::drain_limit);
      end
    foreach (wb[line])
      if (!wb[line].go && tb_cfg::now - wb[line].issued > tb_cfg::drain_limit) begin
        tb_fabric::dump_line(line);
        $fatal(1, "[%0d] agent %0d/%0d: writeback of line %h issued at %0d got no WbGo within %0d cycles",
               tb_cfg::now, socket, id, line, wb[line].issued, tb_cfg::drain_limit);
      end
  endfunction
endclass
