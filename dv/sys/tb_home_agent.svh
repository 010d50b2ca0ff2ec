typedef enum int {
  HOME_SNOOP,  // read waiting for its latency and the combined snoop answer
  HOME_ACK,  // grant sent, waiting for CompAck
  HOME_WB  // WbGo sent, waiting for WbData or WbCancel
} tb_home_phase_e;

typedef struct {
  fab_req_t req;
  bit from_bridge;
  longint arrived;
} tb_home_req_t;

typedef struct {
  fab_req_t req;
  bit from_bridge;
  tb_home_phase_e phase;
  longint ready;
  bit answered;
  bit with_data;
  line_data_t snoop_data;
  bit keep;
  bit poison;
  logic [1:0] beats;
  line_data_t wb_data;
  longint started;
} tb_home_ctx_t;

typedef struct {
  fab_rsp_t rsp;
  longint ready;
} tb_home_go_t;

class tb_home_agent;
  int socket;
  node_t node;
  tb_fabric fabric;
  tb_ref_model ref_model;

  line_data_t memory[line_addr_t];
  tb_home_req_t waiting[$];
  tb_home_ctx_t ctx[int];  // by home_tag
  int lock[line_addr_t];  // home_tag of the transaction that holds the line
  tb_home_go_t goes[$];
  logic [HOME_TAG_W-1:0] next_tag;
  int max_active = 240;  // never reached, so every request starts when its line is free

  int bridge_requests_of[line_addr_t];  // proxy requests and writebacks from the bridge, by line
  longint reads_done;
  longint wbs_done;
  longint cancels;
  longint poisoned;

  function new(int socket, tb_fabric fabric, tb_ref_model ref_model);
    this.socket = socket;
    this.node = NODE_HOME_BASE;
    this.fabric = fabric;
    this.ref_model = ref_model;
  endfunction

  function void reset();
    memory.delete();
    bridge_requests_of.delete();
    waiting.delete();
    ctx.delete();
    lock.delete();
    goes.delete();
  endfunction

  function bit idle();
    return waiting.size() == 0 && ctx.size() == 0 && goes.size() == 0;
  endfunction

  function line_data_t read_memory(line_addr_t line);
    if (!memory.exists(line)) memory[line] = tb_initial_data(line);
    return memory[line];
  endfunction

  // Dirty data reaching memory must be the last written value, because the
  // line has exactly one dirty copy and nobody stores while it travels.
  function void write_memory(line_addr_t line, line_data_t value, string what);
    tb_trace(line, $sformatf("home %0d %s %h", socket, what, value[63:0]));
    ref_model.read_check(line, value, -1 - socket, what);
    memory[line] = value;
  endfunction

  function void receive_req(fab_req_t req, bit from_bridge);
    tb_home_req_t entry;
    socket_t home;
    if (!tb_decode(req.addr, home) || int'(home) != socket)
      tb_error($sformatf("home %0d: request for line %h homed elsewhere", socket, req.addr));
    if (from_bridge) begin
      bridge_requests_of[req.addr]++;

      // Taken into the queue at once, so the credit returns within B.
      fabric.return_egress_credit(req.op == FREQ_WB);
    end
    entry.req = req;
    entry.from_bridge = from_bridge;
    entry.arrived = tb_cfg::now;
    waiting.push_back(entry);
  endfunction

  function void start(tb_home_req_t entry);
    tb_home_ctx_t fresh;
    fab_snp_t snp;
    tb_home_go_t go;
    int tag;
    while (ctx.exists(int'(next_tag))) next_tag++;
    tag = int'(next_tag);
    next_tag++;
    fresh.phase = HOME_SNOOP;
    fresh.ready = 0;
    fresh.answered = 0;
    fresh.with_data = 0;
    fresh.snoop_data = '0;
    fresh.keep = 0;
    fresh.poison = 0;
    fresh.beats = 0;
    fresh.wb_data = '0;
    fresh.req = entry.req;
    fresh.from_bridge = entry.from_bridge;
    fresh.started = tb_cfg::now;
    lock[entry.req.addr] = tag;
    tb_trace(entry.req.addr, $sformatf("home %0d starts %s from node %0d txn %h as tag %0d", socket, entry.req.op.name(),
                                       entry.req.src, entry.req.txn, tag));
    if (entry.req.op == FREQ_WB) begin
      fresh.phase = HOME_WB;
      go.rsp = '0;
      go.rsp.op = FRSP_WB_GO;
      go.rsp.dst = entry.req.src;
      go.rsp.src = node;
      go.rsp.tag = entry.req.txn;
      go.rsp.addr = entry.req.addr;
      go.ready = tb_cfg::now + tb_cfg::home_latency / 4;
      goes.push_back(go);
      ctx[tag] = fresh;
      return;
    end
    fresh.phase = HOME_SNOOP;
    fresh.ready = tb_cfg::now + tb_cfg::home_latency;
    ctx[tag] = fresh;
    snp = '0;
    snp.op = entry.req.op == FREQ_RD_SHARED ? FSNP_SHARED : FSNP_INV;
    snp.addr = entry.req.addr;
    snp.self_snoop = entry.req.self_snoop;
    snp.req_node = entry.req.src;
    snp.req_txn = entry.req.txn;
    snp.home_node = node;
    snp.home_tag = home_tag_t'(tag);
    fabric.home_snoop(snp);
  endfunction

  function void snoop_result(int tag, bit with_data, line_data_t value, bit keep, bit poison);
    if (!ctx.exists(tag) || ctx[tag].phase != HOME_SNOOP || ctx[tag].answered) begin
      tb_error($sformatf("home %0d: snoop answer for tag %0d not waiting", socket, tag));
      return;
    end
    if (poison) begin
      poisoned++;
      if (!tb_cfg::poison_allowed)
        tb_error($sformatf("home %0d: poisoned snoop answer for line %h", socket, ctx[tag].req.addr));
    end
    ctx[tag].answered = 1;
    ctx[tag].with_data = with_data;
    ctx[tag].snoop_data = value;
    ctx[tag].keep = keep;
    ctx[tag].poison = poison;
  endfunction

  function void grant(int tag);
    tb_home_ctx_t entry;
    fab_dat_t dat;
    line_data_t value;
    grant_e state;
    entry = ctx[tag];
    if (entry.poison) begin
      dat = '0;
      dat.op = FDAT_DATA;
      dat.dst = entry.req.src;
      dat.src = node;
      dat.tag = entry.req.txn;
      dat.home_tag = home_tag_t'(tag);
      dat.state = GRANT_ERR;
      dat.poison = 1;
      dat.addr = entry.req.addr;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        dat.beat = beat[0];
        fabric.home_data(dat);
      end
      ctx[tag].phase = HOME_ACK;
      return;
    end
    if (entry.with_data) write_memory(entry.req.addr, entry.snoop_data, "snoop data to memory");
    value = read_memory(entry.req.addr);
    if (entry.req.op != FREQ_RD_SHARED) state = GRANT_M;
    else state = entry.keep || entry.with_data ? GRANT_S : GRANT_E;
    dat = '0;
    dat.op = FDAT_DATA;
    dat.dst = entry.req.src;
    dat.src = node;
    dat.tag = entry.req.txn;
    dat.home_tag = home_tag_t'(tag);
    dat.state = state;
    dat.addr = entry.req.addr;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      dat.beat = beat[0];
      dat.data = value[beat*BEAT_W+:BEAT_W];
      fabric.home_data(dat);
    end
    ctx[tag].phase = HOME_ACK;
    tb_trace(entry.req.addr, $sformatf("home %0d grants %0d to node %0d, data %h", socket, state, entry.req.src, value[63:0]));
  endfunction

  function void release_line(int tag);
    lock.delete(ctx[tag].req.addr);
    ctx.delete(tag);
  endfunction

  function void receive_rsp(fab_rsp_t rsp);
    int tag;
    tag = int'(rsp.tag);
    if (rsp.op != FRSP_COMP_ACK) begin
      tb_error($sformatf("home %0d: unexpected response op %0d", socket, rsp.op));
      return;
    end
    if (!ctx.exists(tag) || ctx[tag].phase != HOME_ACK || ctx[tag].req.addr != rsp.addr) begin
      tb_error($sformatf("home %0d: CompAck tag %0d line %h from node %0d matches no grant", socket, tag,
                         rsp.addr, rsp.src));
      return;
    end
    reads_done++;
    release_line(tag);
  endfunction

  // WbGo carried the writer's txn, so data and cancel are matched by source
  // node and tag. The line must be the one that writeback holds.
  function void receive_dat(fab_dat_t dat);
    int tag;
    tag = -1;
    foreach (ctx[k])
      if (ctx[k].phase == HOME_WB && ctx[k].req.src == dat.src && ctx[k].req.txn == dat.tag) tag = k;
    if (tag < 0) begin
      tb_error($sformatf("home %0d: %s from node %0d tag %h line %h matches no open writeback", socket, dat.op.name(),
                         dat.src, dat.tag, dat.addr));
      return;
    end
    if (ctx[tag].req.addr != dat.addr) begin
      tb_error($sformatf("home %0d: %s from node %0d tag %h is for line %h, the writeback is for %h", socket,
                         dat.op.name(), dat.src, dat.tag, dat.addr, ctx[tag].req.addr));
      return;
    end
    tb_trace(dat.addr, $sformatf("home %0d gets %s", socket, dat.op.name()));
    if (dat.op == FDAT_WB_CANCEL) begin
      cancels++;
      release_line(tag);
      return;
    end
    if (dat.op != FDAT_WB_DATA) begin
      tb_error($sformatf("home %0d: unexpected data op %0d", socket, dat.op));
      return;
    end
    if (ctx[tag].beats[dat.beat]) tb_error($sformatf("home %0d: writeback beat twice, line %h", socket, dat.addr));
    ctx[tag].beats[dat.beat] = 1'b1;
    ctx[tag].wb_data[dat.beat*BEAT_W+:BEAT_W] = dat.data;
    if (ctx[tag].beats == 2'b11) begin
      write_memory(dat.addr, ctx[tag].wb_data, "writeback data to memory");
      wbs_done++;
      release_line(tag);
    end
  endfunction

  // CYCLE
  function void tick();
    int started;
    int keep[$];
    started = 0;
    foreach (waiting[k]) begin
      if (started < 2 && ctx.size() < max_active && !lock.exists(waiting[k].req.addr)) begin
        start(waiting[k]);
        started++;
      end else begin
        keep.push_back(k);
      end
    end
    if (started != 0) begin
      tb_home_req_t rest[$];
      foreach (keep[k]) rest.push_back(waiting[keep[k]]);
      waiting = rest;
    end
    while (goes.size() != 0 && goes[0].ready <= tb_cfg::now) fabric.home_response(goes.pop_front().rsp);
    begin
      int due[$];
      foreach (ctx[tag])
        if (ctx[tag].phase == HOME_SNOOP && ctx[tag].answered && ctx[tag].ready <= tb_cfg::now) due.push_back(tag);
      foreach (due[k]) grant(due[k]);
    end
    if (tb_cfg::now % 256 == 0) watchdog();
  endfunction

  function void watchdog();
    foreach (ctx[tag])
      if (tb_cfg::now - ctx[tag].started > tb_cfg::drain_limit) begin
        tb_fabric::dump_line(ctx[tag].req.addr);
        $fatal(1, "[%0d] home %0d: %s of line %h from node %0d (tag %0d) stuck in phase %s since %0d",
               tb_cfg::now, socket, ctx[tag].req.op.name(), ctx[tag].req.addr, ctx[tag].req.src, tag,
               ctx[tag].phase.name(), ctx[tag].started);
      end
    foreach (waiting[k])
      if (tb_cfg::now - waiting[k].arrived > tb_cfg::drain_limit)
        $fatal(1, "[%0d] home %0d: %s of line %h from node %0d waiting since %0d", tb_cfg::now, socket,
               waiting[k].req.op.name(), waiting[k].req.addr, waiting[k].req.src, waiting[k].arrived);
  endfunction
endclass
