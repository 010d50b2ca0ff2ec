// Unit testbench of the sharer filter with its own behavioral model.
module tb_filter;
  import sfx_pkg::*;

  localparam int PORTS = 2;
  localparam int PORT_XS = 0;
  localparam int PORT_IT = 1;
  localparam logic [PIN_W-1:0] PIN_RELEASE = '1;
  localparam int RSP_LATENCY = 3;
  localparam int AGE_MIN_CYCLES = 5;  // reservation accepted to earliest aging write-back

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  sfx_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_filter_if xs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_filter_if it (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                         ready;
  logic       [FILTER_WAYS-1:0] way_empty;
  logic       [FILTER_WAYS-1:0] way_retain;
  err_event_t                   err        [3];  // one per error condition

  sfx_sharer_filter u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .xs        (xs.server),
      .it        (it.server),
      .ready     (ready),
      .way_empty (way_empty),
      .way_retain(way_retain),
      .err       (err)
  );

  // REDUCED BUILD
  // A second filter with few sets, where part of the shipped set index
  // becomes tag. Only the small_sets test drives it.
  localparam int SMALL_SETS = 16;
  localparam int SMALL_SET_W = $clog2(SMALL_SETS);

  sfx_filter_if small_xs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_filter_if small_it (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic small_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FILTER_WAYS-1:0] small_way_empty;
  logic [FILTER_WAYS-1:0] small_way_retain;
  /* verilator lint_on UNUSEDSIGNAL */
  err_event_t small_err[3];
  int small_errors = 0;

  always @(posedge clk) begin
    for (int e = 0; e < 3; e++) begin
      if (rst_n && small_err[e].valid) small_errors++;
    end
  end

  sfx_sharer_filter #(
      .SETS(SMALL_SETS)
  ) u_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .xs        (small_xs.server),
      .it        (small_it.server),
      .ready     (small_ready),
      .way_empty (small_way_empty),
      .way_retain(small_way_retain),
      .err       (small_err)
  );

  // ---------------------------------------------------------------------------
  // TYPES AND STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    int                      id;
    filter_op_e              op;
    line_addr_t              addr;
    logic [FILTER_WAY_W-1:0] way;
    filter_entry_t           entry;
    logic [PIN_W-1:0]        pin;
    logic [PIN_W-1:0]        pin_to;
  } req_t;

  typedef struct {
    longint                  cycle;
    logic [PIN_W-1:0]        pin;
    logic                    hit;
    logic                    reserved;
    logic                    all_pinned;
    logic                    evicting;
    logic [FILTER_WAY_W-1:0] way;
    filter_entry_t           entry;
    logic                    victim_valid;
    line_addr_t              victim_addr;
    filter_entry_t           victim_entry;
  } rsp_t;

  typedef struct {
    int set;
    int way;
    logic [FILTER_TAG_W-1:0] tag;
    bit stale;  // reserved over a valid line
  } pin_t;

  typedef enum {
    SLOT_FREE,
    SLOT_WAIT,
    SLOT_PINNED
  } slot_state_e;

  string test_name;
  bit trace;
  int seed;
  int wake_delay;
  longint max_cycles;
  longint cycle;
  int errors;

  // model
  filter_entry_t m_ram[int];  // key set * FILTER_WAYS + way, absent = invalid
  pin_t m_pin[int];  // pin slot
  int m_count[FILTER_WAYS];
  int m_count_lag[FILTER_WAYS];
  longint m_age_req[int][$];  // by set, acceptance cycles of reservations that asked for aging
  longint m_pin_change[int];  // key set * FILTER_WAYS + way
  rsp_t exp_q[$];
  int err_expected;
  int err_seen;

  // clients
  req_t port_q[PORTS][$];
  req_t cur[PORTS];
  bit cur_valid[PORTS];
  int next_id;
  int accepted_id[PORTS];
  longint accept_cycle[PORTS];
  longint accept_at[int];  // by request id
  slot_state_e slot_state[PIN_SLOTS];
  line_addr_t slot_line[PIN_SLOTS];
  logic [FILTER_WAY_W-1:0] slot_way_tb[PIN_SLOTS];
  bit slot_stale_tb[PIN_SLOTS];
  rsp_t last_rsp[PIN_SLOTS];
  int rsp_count[PIN_SLOTS];

  // observation
  longint last_retain[FILTER_WAYS];
  longint ready_cycle;
  longint reset_release;
  bit swept[FILTER_SETS][FILTER_WAYS];
  int accepts_total;
  int rr_wait[PORTS];
  int aging_writes;
  int all_pinned_seen;
  int evicting_seen;
  int hit_seen;
  int reserved_seen;

  // aging abandon hook
  bit age_hook_armed;
  int age_hook_set;
  req_t age_hook_req;
  longint age_hook_check;
  int age_hook_checked;

  // random traffic
  bit random_on;
  int random_sets[$];
  int random_tags;
  int idle_percent;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic req_t blank_req();
    req_t r;
    r.id = 0;
    r.op = FOP_LOOKUP;
    r.addr = '0;
    r.way = '0;
    r.entry = '0;
    r.pin = '0;
    r.pin_to = '0;
    return r;
  endfunction

  function automatic int key(int set, int way);
    return set * FILTER_WAYS + way;
  endfunction

  function automatic filter_entry_t m_get(int set, int way);
    if (m_ram.exists(key(set, way))) return m_ram[key(set, way)];
    return '0;
  endfunction

  function automatic int set_of(line_addr_t a);
    return int'(a[FILTER_SET_W-1:0]);
  endfunction

  function automatic logic [FILTER_TAG_W-1:0] tag_of(line_addr_t a);
    return a[LINE_W-1:FILTER_SET_W];
  endfunction

  function automatic line_addr_t line(int set, int tag);
    return {FILTER_TAG_W'(tag), FILTER_SET_W'(set)};
  endfunction

  function automatic bit line_in_use(line_addr_t a);
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (slot_state[s] != SLOT_FREE && slot_line[s] == a) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  function automatic void m_reset();
    m_ram.delete();
    m_pin.delete();
    m_age_req.delete();
    m_pin_change.delete();
    exp_q.delete();
    for (int w = 0; w < FILTER_WAYS; w++) begin
      m_count[w] = 0;
      m_count_lag[w] = 0;
    end
  endfunction

  function automatic void m_take_pin(int pin, int set, int way, logic [FILTER_TAG_W-1:0] tag,
                                     bit stale);
    m_pin[pin] = '{set: set, way: way, tag: tag, stale: stale};
    m_pin_change[key(set, way)] = cycle;
  endfunction

  function automatic void m_lookup(req_t r);
    rsp_t x;
    int set = set_of(r.addr);
    logic [FILTER_TAG_W-1:0] tag = tag_of(r.addr);
    bit pinned[FILTER_WAYS];
    bit other[FILTER_WAYS];
    int hit_way = -1;
    int victim = -1;

    if (r.pin >= PIN_SLOTS || m_pin.exists(int'(r.pin))) begin
      err_expected++;
      if (r.pin < PIN_SLOTS && slot_state[r.pin] == SLOT_WAIT && slot_line[r.pin] == r.addr) begin
        slot_state[r.pin] = SLOT_FREE;
      end
      return;
    end
    x = '{default: '0};
    x.cycle = cycle + RSP_LATENCY;
    x.pin = r.pin;
    foreach (m_pin[s]) begin
      if (m_pin[s].set == set) begin
        pinned[m_pin[s].way] = 1'b1;
        if (m_pin[s].tag != tag) other[m_pin[s].way] = 1'b1;
      end
    end

    // a RAM match in a way held for another line is that line's old copy
    for (int w = 0; w < FILTER_WAYS; w++) begin
      filter_entry_t e = m_get(set, w);
      if (e.valid && e.tag == tag) begin
        if (other[w]) x.evicting = 1'b1;
        else if (hit_way < 0) hit_way = w;
      end
    end

    if (hit_way >= 0) begin
      x.hit   = 1'b1;
      x.way   = FILTER_WAY_W'(hit_way);
      x.entry = m_get(set, hit_way);
      m_take_pin(r.pin, set, hit_way, tag, 1'b0);
    end else if (r.op == FOP_LOOKUP) begin
      for (int w = 0; w < FILTER_WAYS && victim < 0; w++) begin
        if (!pinned[w] && !m_get(set, w).valid) victim = w;
      end
      for (int w = 0; w < FILTER_WAYS && victim < 0; w++) begin
        if (!pinned[w] && !m_get(set, w).nru) victim = w;
      end
      if (victim < 0) begin
        for (int w = 0; w < FILTER_WAYS && victim < 0; w++) begin
          if (!pinned[w]) victim = w;
        end
        if (victim >= 0) m_age_req[set].push_back(cycle);
        if (trace && victim >= 0)
          $display("[%0d] model age request set %0d pin %0d", cycle, set, r.pin);
      end
      if (victim < 0) begin
        x.all_pinned = 1'b1;
      end else begin
        filter_entry_t old = m_get(set, victim);
        x.reserved  = 1'b1;
        x.way       = FILTER_WAY_W'(victim);
        x.entry.tag = tag;
        if (old.valid) begin
          x.victim_valid = 1'b1;
          x.victim_addr  = {old.tag, FILTER_SET_W'(set)};
          x.victim_entry = old;
        end
        m_take_pin(r.pin, set, victim, tag, old.valid);
      end
    end
    exp_q.push_back(x);
  endfunction

  function automatic bit m_write_legal(req_t r);
    int set = set_of(r.addr);
    logic [FILTER_TAG_W-1:0] tag = tag_of(r.addr);
    if (r.pin >= PIN_SLOTS || !m_pin.exists(int'(r.pin))) return 1'b0;
    return m_pin[r.pin].set == set && m_pin[r.pin].way == r.way && m_pin[r.pin].tag == tag &&
        (!r.entry.valid || r.entry.tag == tag);
  endfunction

  function automatic bit m_write(req_t r);
    int set = set_of(r.addr);
    logic [FILTER_TAG_W-1:0] tag = tag_of(r.addr);
    filter_entry_t old;
    filter_entry_t e;
    bit ok;

    ok = m_write_legal(r);
    if (!ok) begin
      err_expected++;
      return 1'b0;
    end

    // a way that slept may take its first write only wake_delay cycles after waking
    if (cycle < last_retain[r.way] + 1 + wake_delay) begin
      fail($sformatf(
           "write to way %0d at %0d, retained until %0d, wake delay %0d",
           r.way,
           cycle,
           last_retain[r.way],
           wake_delay
           ));
    end

    old = m_get(set, r.way);
    e = r.entry;
    e.nru = 1'b1;
    m_ram[key(set, r.way)] = e;
    if (e.valid && !old.valid) m_count[r.way]++;
    if (!e.valid && old.valid) m_count[r.way]--;
    m_pin.delete(int'(r.pin));
    m_pin_change[key(set, r.way)] = cycle;
    return 1'b1;
  endfunction

  // a reservation over a valid line must end with a write, never a release
  function automatic bit m_move(req_t r);
    bit ok = r.pin < PIN_SLOTS && m_pin.exists(int'(r.pin));
    if (ok) begin
      ok = (r.pin_to == PIN_RELEASE && !m_pin[r.pin].stale) ||
          (r.pin_to < PIN_SLOTS && !m_pin.exists(int'(r.pin_to)));
    end
    if (!ok) begin
      err_expected++;
      return 1'b0;
    end
    m_pin_change[key(m_pin[r.pin].set, m_pin[r.pin].way)] = cycle;
    if (r.pin_to != PIN_RELEASE) m_pin[r.pin_to] = m_pin[r.pin];
    m_pin.delete(int'(r.pin));
    return 1'b1;
  endfunction

  // The filter chooses when to age a set. The model checks each aging
  // write-back it sees: a reservation accepted at least AGE_MIN_CYCLES earlier
  // must have asked for it, only valid ways may be written, with the model's
  // entry and nru clear, and every unpinned valid way must be included unless
  // its pin changed in the last cycles. Requests that old are then served.
  function automatic void m_aging(int set, logic [FILTER_WAYS-1:0] mask,
                                  filter_entry_t data[FILTER_WAYS]);
    bit pinned[FILTER_WAYS];
    if (!m_age_req.exists(
            set
        ) || m_age_req[set].size() == 0 || m_age_req[set][0] + AGE_MIN_CYCLES > cycle) begin
      fail($sformatf("aging write to set %0d that did not ask for it", set));
    end
    foreach (m_pin[s]) if (m_pin[s].set == set) pinned[m_pin[s].way] = 1'b1;
    for (int w = 0; w < FILTER_WAYS; w++) begin
      filter_entry_t e = m_get(set, w);
      bit settled = !m_pin_change.exists(key(set, w)) || m_pin_change[key(set, w)] + 4 < cycle;
      if (mask[w]) begin
        filter_entry_t want = e;
        want.nru = 1'b0;
        if (!e.valid) fail($sformatf("aging wrote invalid way %0d of set %0d", w, set));
        else if (data[w] != want)
          fail($sformatf("aging data of set %0d way %0d is %h, model %h", set, w, data[w], want));
        else m_ram[key(set, w)] = want;
      end else if (e.valid && !pinned[w] && settled) begin
        fail($sformatf("aging of set %0d skipped unpinned valid way %0d", set, w));
      end
    end
    while (m_age_req.exists(
        set
    ) && m_age_req[set].size() > 0 && m_age_req[set][0] + AGE_MIN_CYCLES <= cycle) begin
      void'(m_age_req[set].pop_front());
    end
    aging_writes++;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER, MONITOR AND CHECKS (ONCE PER CYCLE AT THE FALLING EDGE)
  // ---------------------------------------------------------------------------
  // a move goes on the move channel of its port, every other op on the request channel
  task automatic drive_port(int p);
    bit is_move = cur[p].op == FOP_MOVE;
    if (p == PORT_XS) begin
      xs.req_valid   = cur_valid[p] && !is_move;
      xs.req_op      = cur[p].op;
      xs.req_addr    = cur[p].addr;
      xs.req_way     = cur[p].way;
      xs.req_entry   = cur[p].entry;
      xs.req_pin     = cur[p].pin;
      xs.move_valid  = cur_valid[p] && is_move;
      xs.move_addr   = cur[p].addr;
      xs.move_pin    = cur[p].pin;
      xs.move_pin_to = cur[p].pin_to;
    end else begin
      it.req_valid   = cur_valid[p] && !is_move;
      it.req_op      = cur[p].op;
      it.req_addr    = cur[p].addr;
      it.req_way     = cur[p].way;
      it.req_entry   = cur[p].entry;
      it.req_pin     = cur[p].pin;
      it.move_valid  = cur_valid[p] && is_move;
      it.move_addr   = cur[p].addr;
      it.move_pin    = cur[p].pin;
      it.move_pin_to = cur[p].pin_to;
    end
  endtask

  function automatic void check_response();
    rsp_t a;
    if (xs.rsp_valid !== it.rsp_valid) fail("rsp_valid differs between the ports");
    if (!xs.rsp_valid) begin
      if (exp_q.size() > 0 && exp_q[0].cycle <= cycle) begin
        fail($sformatf("missing response for pin %0d", exp_q[0].pin));
        void'(exp_q.pop_front());
      end
      return;
    end
    a = '{
        cycle: cycle,
        pin: xs.rsp_pin,
        hit: xs.rsp_hit,
        reserved: xs.rsp_reserved,
        all_pinned: xs.rsp_all_pinned,
        evicting: xs.rsp_evicting,
        way: xs.rsp_way,
        entry: xs.rsp_entry,
        victim_valid: xs.rsp_victim_valid,
        victim_addr: xs.rsp_victim_addr,
        victim_entry: xs.rsp_victim_entry
    };
    if ({it.rsp_pin, it.rsp_hit, it.rsp_reserved, it.rsp_all_pinned, it.rsp_evicting, it.rsp_way,
         it.rsp_entry, it.rsp_victim_valid, it.rsp_victim_addr, it.rsp_victim_entry} !==
        {a.pin, a.hit, a.reserved, a.all_pinned, a.evicting, a.way, a.entry, a.victim_valid,
         a.victim_addr, a.victim_entry}) begin
      fail("response differs between the ports");
    end
    if (exp_q.size() == 0) begin
      fail($sformatf("unexpected response for pin %0d", a.pin));
      return;
    end
    if (exp_q[0] != a) begin
      fail($sformatf("response mismatch\n  dut   %p\n  model %p", a, exp_q[0]));
    end
    a = exp_q.pop_front();
    last_rsp[a.pin] = a;
    rsp_count[a.pin]++;
    if (a.hit) hit_seen++;
    if (a.reserved) reserved_seen++;
    if (a.all_pinned) all_pinned_seen++;
    if (a.evicting) evicting_seen++;
    if (slot_state[a.pin] == SLOT_WAIT) begin
      if (a.hit || a.reserved) begin
        slot_state[a.pin]    = SLOT_PINNED;
        slot_way_tb[a.pin]   = a.way;
        slot_stale_tb[a.pin] = a.reserved && a.victim_valid;
      end else begin
        slot_state[a.pin] = SLOT_FREE;
      end
    end
  endfunction

  // The counts include a write from the second cycle after its acceptance, so
  // they are compared with the model as it stood one cycle earlier.
  function automatic void check_state();
    for (int w = 0; w < FILTER_WAYS; w++) begin
      if (way_empty[w] !== (m_count_lag[w] == 0)) begin
        fail($sformatf("way_empty[%0d] = %b, model count %0d", w, way_empty[w], m_count_lag[w]));
      end
      if (u_dut.u_occupancy.count_q[w] != (FILTER_SET_W + 1)'(m_count_lag[w])) begin
        fail($sformatf(
             "way %0d count %0d, model %0d", w, u_dut.u_occupancy.count_q[w], m_count_lag[w]));
      end
      if (way_retain[w]) begin
        last_retain[w] = cycle;
        if (m_count_lag[w] != 0) begin
          fail($sformatf("way %0d retained with %0d entries", w, m_count_lag[w]));
        end
      end
      m_count_lag[w] = m_count[w];
    end
    foreach (err[e]) begin
      if (err[e].valid) begin
        err_seen++;
        if (err[e].code != ERR_NO_ENTRY || err[e].source != SRC_FILTER)
          fail($sformatf("err event %p", err[e]));
        if (err_seen > err_expected) fail("error event without a protocol violation");
      end
    end
  endfunction

  function automatic void note_accept(int p, req_t r, bit ok);
    accepted_id[p]  = r.id;
    accept_cycle[p] = cycle;
    accept_at[r.id] = cycle;
    accepts_total++;
    if (!ok) begin
      if (r.op == FOP_MOVE && r.pin_to < PIN_SLOTS && slot_state[r.pin_to] == SLOT_WAIT) begin
        slot_state[r.pin_to] = SLOT_FREE;
      end
      return;
    end
    if (r.op == FOP_WRITE) slot_state[r.pin] = SLOT_FREE;
    if (r.op == FOP_MOVE) begin
      if (r.pin_to != PIN_RELEASE) begin
        slot_state[r.pin_to] = SLOT_PINNED;
        slot_line[r.pin_to] = slot_line[r.pin];
        slot_way_tb[r.pin_to] = slot_way_tb[r.pin];
        slot_stale_tb[r.pin_to] = slot_stale_tb[r.pin];
      end
      slot_state[r.pin] = SLOT_FREE;
    end
  endfunction

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      cur_valid[p] = 1'b0;
      cur[p] = blank_req();
      drive_port(p);
    end
    forever begin
      @(negedge clk);
      if (!rst_n) continue;

      // registered outputs of this cycle
      check_response();
      check_state();
      if (!ready) begin
        for (int w = 0; w < FILTER_WAYS; w++) begin
          if (u_dut.ram_en[w] && u_dut.ram_we[w] && !u_dut.ram_wdata[w].valid) begin
            swept[u_dut.ram_addr][w] = 1'b1;
          end
        end
      end else if (ready_cycle < 0) begin
        ready_cycle = cycle;
        for (int s = 0; s < FILTER_SETS; s++) begin
          for (int w = 0; w < FILTER_WAYS; w++) begin
            if (!swept[s][w]) fail($sformatf("set %0d way %0d not cleared by the sweep", s, w));
          end
        end
        if (cycle - reset_release < FILTER_SETS) fail("ready rose before every row was swept");
      end

      // new requests
      if (random_on && ready) random_step();
      for (int p = 0; p < PORTS; p++) begin
        if (!cur_valid[p] && port_q[p].size() > 0) begin
          cur[p] = port_q[p].pop_front();
          cur_valid[p] = 1'b1;
        end
        drive_port(p);
      end
      #1;

      // acceptance at the coming edge, moves ahead of the array access
      begin
        bit acc[PORTS];
        acc[PORT_XS] = cur_valid[PORT_XS] &&
            (cur[PORT_XS].op == FOP_MOVE ? xs.move_ready : xs.req_ready);
        acc[PORT_IT] = cur_valid[PORT_IT] &&
            (cur[PORT_IT].op == FOP_MOVE ? it.move_ready : it.req_ready);
        if ((xs.req_ready && !xs.req_valid) || (it.req_ready && !it.req_valid) ||
            (xs.move_ready && !xs.move_valid) || (it.move_ready && !it.move_valid))
          fail("ready without a request");
        if (!ready && (xs.req_ready || it.req_ready || xs.move_ready || it.move_ready))
          fail("request accepted before ready");
        // a lookup accepted in the cycle of a write-back reads the RAM after it
        if (u_dut.age_write) begin
          filter_entry_t data[FILTER_WAYS];
          for (int w = 0; w < FILTER_WAYS; w++) data[w] = u_dut.ram_wdata[w];
          m_aging(int'(u_dut.ram_addr), u_dut.age_mask, data);
        end
        for (int p = 0; p < PORTS; p++) begin
          if (acc[p] && cur[p].op == FOP_MOVE) begin
            note_accept(p, cur[p], m_move(cur[p]));
          end
        end
        for (int p = 0; p < PORTS; p++) begin
          if (acc[p] && cur[p].op != FOP_MOVE) begin
            if (cur[p].op == FOP_WRITE) begin
              note_accept(p, cur[p], m_write(cur[p]));
            end else begin
              m_lookup(cur[p]);
              note_accept(p, cur[p], 1'b1);
            end
          end
        end
        // round robin: an array access that can go loses at most one cycle in a row
        for (int p = 0; p < PORTS; p++) begin
          if (cur_valid[p] && !acc[p] && cur[p].op != FOP_MOVE && ready &&
              !(cur[p].op == FOP_WRITE && m_write_legal(
                  cur[p]
              ) && !u_dut.way_awake[cur[p].way])) begin
            rr_wait[p]++;
            if (rr_wait[p] > 1)
              fail($sformatf("port %0d lost arbitration %0d cycles in a row", p, rr_wait[p]));
          end else begin
            rr_wait[p] = 0;
          end
        end
        for (int p = 0; p < PORTS; p++) if (acc[p]) cur_valid[p] = 1'b0;
        // a write to the set right after its aging read must cancel the write-back
        if (cycle == age_hook_check) begin
          if (u_dut.age_write) fail("aging write-back not abandoned after a write to its set");
          age_hook_checked++;
        end
        if (age_hook_armed && u_dut.age_read && int'(u_dut.age_set_q) == age_hook_set) begin
          port_q[PORT_XS].push_back(age_hook_req);
          age_hook_armed = 1'b0;
          age_hook_check = cycle + 2;
        end
      end
    end
  end

  // aging trace for debugging (+trace)
  always @(negedge clk) begin
    if (trace) begin
      if (u_dut.commit && u_dut.age_request)
        $display("[%0d] age request set %0d", cycle, u_dut.s2_set);
      if (u_dut.age_read) $display("[%0d] age read set %0d", cycle, u_dut.age_set_q);
      if (u_dut.age_write)
        $display("[%0d] age write set %0d mask %b", cycle, u_dut.s2_set, u_dut.age_mask);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles)
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
  end

  // ---------------------------------------------------------------------------
  // CLIENT TASKS
  // ---------------------------------------------------------------------------
  task automatic send(int p, req_t r, output longint at);
    r.id = ++next_id;
    port_q[p].push_back(r);
    wait (accepted_id[p] >= r.id);
    at = accept_cycle[p];
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic lookup(int p, filter_op_e op, line_addr_t a, int pin, output rsp_t x);
    req_t r = blank_req();
    longint at;
    int count_before = rsp_count[pin];
    r.op = op;
    r.addr = a;
    r.pin = PIN_W'(pin);
    slot_state[pin] = SLOT_WAIT;
    slot_line[pin] = a;
    send(p, r, at);
    wait (rsp_count[pin] != count_before);
    x = last_rsp[pin];
  endtask

  task automatic write(int p, line_addr_t a, int pin, int way, filter_entry_t e);
    req_t   r = blank_req();
    longint at;
    r.op = FOP_WRITE;
    r.addr = a;
    r.pin = PIN_W'(pin);
    r.way = FILTER_WAY_W'(way);
    r.entry = e;
    send(p, r, at);
  endtask

  task automatic move(int p, int from, int to, output longint at);
    req_t r = blank_req();
    r.op = FOP_MOVE;
    r.pin = PIN_W'(from);
    r.pin_to = PIN_W'(to);
    send(p, r, at);
  endtask

  function automatic filter_entry_t entry_for(line_addr_t a, int presence);
    filter_entry_t e = '0;
    e.tag = tag_of(a);
    e.valid = 1'b1;
    e.presence = presence_t'(presence);
    e.owner_valid = presence[0];
    return e;
  endfunction

  // look up a line, expect a reservation, and write it valid
  task automatic install(int p, line_addr_t a, int pin, output int way);
    rsp_t x;
    lookup(p, FOP_LOOKUP, a, pin, x);
    if (!x.reserved) fail($sformatf("install of %h was not reserved: %p", a, x));
    way = x.way;
    write(p, a, pin, x.way, entry_for(a, 1));
  endtask

  task automatic expect_rsp(string what, rsp_t x, bit hit, bit reserved, bit all_pinned,
                            bit evicting, int way);
    if (x.hit != hit || x.reserved != reserved || x.all_pinned != all_pinned ||
        x.evicting != evicting || (way >= 0 && x.way != way)) begin
      fail($sformatf(
           "%s: got hit %b reserved %b all_pinned %b evicting %b way %0d",
           what,
           x.hit,
           x.reserved,
           x.all_pinned,
           x.evicting,
           x.way
           ));
    end
  endtask

  task automatic drain();
    wait (port_q[0].size() == 0 && port_q[1].size() == 0 && !cur_valid[0] && !cur_valid[1]);
    idle(RSP_LATENCY + 2);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  // xs owns slots 0 to 39 and 96 to 111, it owns 40 to 95
  function automatic bit slot_owner(int s, int p);
    return (p == PORT_XS) == (s < 40 || s >= PIN_XSNP_BASE);
  endfunction

  function automatic int pick_slot(int p, slot_state_e st);
    int c[$];
    for (int s = 0; s < PIN_SLOTS; s++) if (slot_owner(s, p) && slot_state[s] == st) c.push_back(s);
    if (c.size() == 0) return -1;
    return c[$urandom_range(c.size()-1)];
  endfunction

  function automatic void random_step();
    for (int p = 0; p < PORTS; p++) begin
      int   dice;
      req_t r;
      if (port_q[p].size() > 0 || cur_valid[p]) continue;
      if ($urandom_range(99) < idle_percent) continue;
      r = blank_req();
      r.id = ++next_id;
      dice = $urandom_range(99);
      // pin-heavy phases alternate with release-heavy ones so that sets fill with pins
      if (((cycle / 2000) % 2) == 1 && dice >= 45 && dice < 85 && $urandom_range(3) != 0) continue;
      if (dice < 45) begin
        int s = pick_slot(p, SLOT_FREE);
        line_addr_t a = line(
            random_sets[$urandom_range(random_sets.size()-1)], $urandom_range(random_tags - 1)
        );
        if (s < 0 || line_in_use(a)) continue;
        r.op = ($urandom_range(3) == 0) ? FOP_CHECK : FOP_LOOKUP;
        r.addr = a;
        r.pin = PIN_W'(s);
        slot_state[s] = SLOT_WAIT;
        slot_line[s] = a;
      end else if (dice < 85) begin
        int s = pick_slot(p, SLOT_PINNED);
        if (s < 0) continue;
        r.op = FOP_WRITE;
        r.addr = slot_line[s];
        r.pin = PIN_W'(s);
        r.way = slot_way_tb[s];
        r.entry = entry_for(slot_line[s], $urandom_range(7));
        r.entry.valid = $urandom_range(9) != 0;
        r.entry.nru = $urandom_range(1);
      end else begin
        int s = pick_slot(p, SLOT_PINNED);
        int t = pick_slot(p, SLOT_FREE);
        if (s < 0) continue;
        r.op = FOP_MOVE;
        r.pin = PIN_W'(s);
        r.pin_to = (t < 0 || $urandom_range(3) == 0) ? PIN_RELEASE : PIN_W'(t);
        if (r.pin_to == PIN_RELEASE && slot_stale_tb[s]) continue;
        // the slot becomes busy now so no lookup is sent into it meanwhile
        if (r.pin_to != PIN_RELEASE) slot_state[t] = SLOT_WAIT;
      end
      port_q[p].push_back(r);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      port_q[p].delete();
      cur_valid[p] = 1'b0;
      drive_port(p);
    end
    m_reset();
    for (int s = 0; s < PIN_SLOTS; s++) slot_state[s] = SLOT_FREE;
    for (int s = 0; s < FILTER_SETS; s++) for (int w = 0; w < FILTER_WAYS; w++) swept[s][w] = 1'b0;
    for (int w = 0; w < FILTER_WAYS; w++) last_retain[w] = -1000;
    err_expected = 0;
    rr_wait[0] = 0;
    rr_wait[1] = 0;
    err_seen = 0;
    ready_cycle = -1;
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_release = cycle;
  endtask

  task automatic wait_ready();
    wait (ready);
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_sweep();
    rsp_t x;
    int way;
    req_t r = blank_req();
    longint at;
    // a request waits from the first cycle after reset
    r.op = FOP_LOOKUP;
    r.addr = line(5, 77);
    r.pin = 7'd3;
    slot_state[3] = SLOT_WAIT;
    slot_line[3] = r.addr;
    send(PORT_IT, r, at);
    if (at < reset_release + FILTER_SETS) fail($sformatf("lookup accepted at %0d", at));
    wait (rsp_count[3] == 1);
    expect_rsp("first lookup", last_rsp[3], 0, 1, 0, 0, 0);
    write(PORT_IT, r.addr, 3, 0, entry_for(r.addr, 1));
    // wake ways 0 to 3 and fill them in many sets, none may hold anything
    for (int i = 0; i < 64; i++) begin
      int set = (i * 97 + 11) % FILTER_SETS;
      for (int t = 0; t < 4; t++) begin
        install(i % 2, line(set, 1000 + t), 10 + i % 8, way);
        if (way != t) fail($sformatf("set %0d fill %0d landed in way %0d", set, t, way));
      end
    end
    drain();
  endtask

  task automatic test_hit_miss();
    rsp_t x;
    int way;
    line_addr_t a = line(100, 5);
    line_addr_t b = line(100, 6);
    lookup(PORT_XS, FOP_CHECK, a, 1, x);
    expect_rsp("check of absent line", x, 0, 0, 0, 0, 0);
    lookup(PORT_XS, FOP_LOOKUP, a, 1, x);
    expect_rsp("lookup miss", x, 0, 1, 0, 0, 0);
    if (x.entry.tag != tag_of(a) || x.entry.valid || x.victim_valid) fail("reserved entry fields");
    write(PORT_XS, a, 1, x.way, entry_for(a, 5));
    lookup(PORT_IT, FOP_LOOKUP, a, 50, x);
    expect_rsp("lookup hit", x, 1, 0, 0, 0, 0);
    if (x.entry.presence != 3'd5 || !x.entry.nru) fail("hit entry fields");
    write(PORT_IT, a, 50, 0, entry_for(a, 2));
    lookup(PORT_IT, FOP_CHECK, a, 51, x);
    expect_rsp("check hit", x, 1, 0, 0, 0, 0);
    if (x.entry.presence != 3'd2) fail("check did not see the second write");
    install(PORT_XS, b, 2, way);
    if (way != 1) fail($sformatf("second line in way %0d", way));
    // an invalid write frees the way for the next miss
    begin
      filter_entry_t e = entry_for(a, 0);
      e.valid = 1'b0;
      write(PORT_IT, a, 51, 0, e);
    end
    lookup(PORT_XS, FOP_CHECK, a, 3, x);
    expect_rsp("check after invalidation", x, 0, 0, 0, 0, 0);
    lookup(PORT_XS, FOP_LOOKUP, line(100, 9), 3, x);
    expect_rsp("lookup reuses the freed way", x, 0, 1, 0, 0, 0);
    drain();
  endtask

  // fill one set with 16 lines, tags base to base + 15 in ways 0 to 15
  task automatic fill_set(int set, int base);
    int way;
    for (int t = 0; t < FILTER_WAYS; t++) begin
      install(t % 2, line(set, base + t), 20 + t, way);
      if (way != t) fail($sformatf("fill of set %0d put tag %0d in way %0d", set, base + t, way));
    end
  endtask

  task automatic test_victim_order();
    rsp_t x;
    int   set = 300;
    int   aging_before;
    fill_set(set, 0);
    // pin ways 0 and 1 by hits
    lookup(PORT_XS, FOP_LOOKUP, line(set, 0), 60, x);
    lookup(PORT_XS, FOP_LOOKUP, line(set, 1), 61, x);
    // every nru bit is set, so the lowest unpinned way goes
    aging_before = aging_writes;
    lookup(PORT_IT, FOP_LOOKUP, line(set, 50), 62, x);
    expect_rsp("victim without clear nru", x, 0, 1, 0, 0, 2);
    if (!x.victim_valid || x.victim_addr != line(set, 2)) fail("victim fields");
    idle(20);
    if (aging_writes == aging_before) fail("no aging write-back in idle cycles");
    write(PORT_IT, line(set, 50), 62, 2, entry_for(line(set, 50), 1));
    // aged ways 3 to 15 now have nru clear, ways 2 (just written) has it set
    lookup(PORT_IT, FOP_LOOKUP, line(set, 51), 63, x);
    expect_rsp("victim by nru", x, 0, 1, 0, 0, 3);
    write(PORT_IT, line(set, 51), 63, 3, entry_for(line(set, 51), 1));
    // an invalid way goes first, even above clear nru ways
    lookup(PORT_XS, FOP_LOOKUP, line(set, 9), 64, x);
    expect_rsp("hit before invalidation", x, 1, 0, 0, 0, 9);
    begin
      filter_entry_t e = entry_for(line(set, 9), 0);
      e.valid = 1'b0;
      write(PORT_XS, line(set, 9), 64, 9, e);
    end
    lookup(PORT_IT, FOP_LOOKUP, line(set, 52), 65, x);
    expect_rsp("invalid way first", x, 0, 1, 0, 0, 9);
    if (x.victim_valid) fail("invalid way reported a victim");
    // pinned ways 0, 1 and 9 are skipped by the nru choice
    lookup(PORT_IT, FOP_LOOKUP, line(set, 53), 66, x);
    expect_rsp("nru skips pinned", x, 0, 1, 0, 0, 4);
    drain();
  endtask

  task automatic test_aging_abandon();
    rsp_t x;
    int   set = 800;
    int   writes_before;
    fill_set(set, 0);
    lookup(PORT_XS, FOP_LOOKUP, line(set, 0), 60, x);
    expect_rsp("pin way 0", x, 1, 0, 0, 0, 0);
    age_hook_req = blank_req();
    age_hook_req.id = ++next_id;
    age_hook_req.op = FOP_WRITE;
    age_hook_req.addr = line(set, 0);
    age_hook_req.pin = 7'd60;
    age_hook_req.way = '0;
    age_hook_req.entry = entry_for(line(set, 0), 3);
    age_hook_set = set;
    age_hook_checked = 0;
    age_hook_armed = 1'b1;
    writes_before = aging_writes;
    lookup(PORT_XS, FOP_LOOKUP, line(set, 30), 61, x);
    expect_rsp("reserve without clear nru", x, 0, 1, 0, 0, 1);
    idle(30);
    if (age_hook_armed || age_hook_checked != 1) fail("aging read of the set was not seen");
    if (aging_writes != writes_before + 1) fail("abandoned aging was not retried");
    write(PORT_XS, line(set, 30), 61, 1, entry_for(line(set, 30), 1));
    lookup(PORT_IT, FOP_LOOKUP, line(set, 31), 62, x);
    expect_rsp("nru choice after the retried aging", x, 0, 1, 0, 0, 0);
    drain();
  endtask

  task automatic test_pin_all();
    rsp_t x;
    longint at;
    int set = 400;
    fill_set(set, 0);
    for (int t = 0; t < FILTER_WAYS; t++) begin
      lookup(t % 2, FOP_LOOKUP, line(set, t), (t % 2 == 0) ? t : 40 + t, x);
      expect_rsp("pin by hit", x, 1, 0, 0, 0, t);
    end
    lookup(PORT_XS, FOP_LOOKUP, line(set, 99), 30, x);
    expect_rsp("all pinned", x, 0, 0, 1, 0, 0);
    lookup(PORT_XS, FOP_CHECK, line(set, 99), 30, x);
    expect_rsp("check with all pinned", x, 0, 0, 0, 0, 0);
    // release way 5 without a write and retry
    move(PORT_IT, 45, PIN_RELEASE, at);
    lookup(PORT_XS, FOP_LOOKUP, line(set, 99), 30, x);
    expect_rsp("retry after release", x, 0, 1, 0, 0, 5);
    drain();
  endtask

  task automatic release_pin(int p, int pin);
    longint at;
    move(p, pin, PIN_RELEASE, at);
  endtask

  // victim the model would choose for a lookup of a new line in a set
  function automatic int m_victim(int set);
    bit pinned[FILTER_WAYS];
    foreach (m_pin[s]) if (m_pin[s].set == set) pinned[m_pin[s].way] = 1'b1;
    for (int w = 0; w < FILTER_WAYS; w++) if (!pinned[w] && !m_get(set, w).valid) return w;
    for (int w = 0; w < FILTER_WAYS; w++) if (!pinned[w] && !m_get(set, w).nru) return w;
    for (int w = 0; w < FILTER_WAYS; w++) if (!pinned[w]) return w;
    return -1;
  endfunction

  // writes that reach the pin table in the cycle their slot changes
  task automatic test_pin_record_race();
    rsp_t   x;
    req_t   r[3];
    longint at_move;
    longint at_write;
    int     way;
    line_addr_t a = line(510, 1);
    line_addr_t b = line(511, 1);
    line_addr_t c = line(511, 2);

    // a write through the slot that a move fills in the same cycle
    lookup(PORT_XS, FOP_LOOKUP, a, 8, x);
    expect_rsp("reserve a", x, 0, 1, 0, 0, -1);
    way = x.way;
    idle(wake_delay + 2);
    r[0] = blank_req();
    r[0].op = FOP_WRITE;
    r[0].addr = a;
    r[0].pin = 7'd75;
    r[0].way = FILTER_WAY_W'(way);
    r[0].entry = entry_for(a, 2);
    fork
      move(PORT_XS, 8, 75, at_move);
      send(PORT_IT, r[0], at_write);
    join
    if (at_move != at_write)
      fail($sformatf("move accepted at %0d, write at %0d", at_move, at_write));
    lookup(PORT_IT, FOP_CHECK, a, 76, x);
    expect_rsp("write through the filled slot", x, 1, 0, 0, 0, way);
    if (x.entry.presence != 3'd2) fail("write through the filled slot was lost");
    release_pin(PORT_IT, 76);

    // a write that reads its slot in the cycle its lookup pins it, into a way
    // that a holds awake
    way = m_victim(set_of(b));
    if (!u_dut.way_awake[way]) fail($sformatf("way %0d asleep", way));
    for (int i = 0; i < 3; i++) begin
      r[i] = blank_req();
      r[i].id = ++next_id;
    end
    r[0].op = FOP_LOOKUP;
    r[0].addr = b;
    r[0].pin = 7'd77;
    r[1].op = FOP_CHECK;
    r[1].addr = c;
    r[1].pin = 7'd78;
    r[2].op = FOP_WRITE;
    r[2].addr = b;
    r[2].pin = 7'd77;
    r[2].way = FILTER_WAY_W'(way);
    r[2].entry = entry_for(b, 4);
    slot_state[77] = SLOT_WAIT;
    slot_line[77] = b;
    slot_state[78] = SLOT_WAIT;
    slot_line[78] = c;
    for (int i = 0; i < 3; i++) port_q[PORT_IT].push_back(r[i]);
    wait (accepted_id[PORT_IT] >= r[2].id);
    if (accept_at[r[2].id] != accept_at[r[0].id] + 2)
      fail($sformatf("write accepted at %0d, its lookup at %0d", accept_at[r[2].id],
                     accept_at[r[0].id]));
    lookup(PORT_IT, FOP_CHECK, b, 79, x);
    expect_rsp("write behind its lookup", x, 1, 0, 0, 0, way);
    if (x.entry.presence != 3'd4) fail("write behind its lookup was lost");
    release_pin(PORT_IT, 79);
    if (err_seen != 0) fail($sformatf("%0d error events", err_seen));
    drain();
  endtask

  task automatic test_pin_move();
    rsp_t x;
    longint at_move;
    longint at_other;
    int way;
    line_addr_t a = line(500, 1);
    line_addr_t b = line(501, 1);
    install(PORT_IT, a, 3, way);
    lookup(PORT_IT, FOP_LOOKUP, a, 3, x);
    expect_rsp("hit", x, 1, 0, 0, 0, 0);
    move(PORT_IT, 3, 70, at_move);
    // the old slot no longer holds the pin
    write(PORT_IT, a, 3, 0, entry_for(a, 2));
    idle(3);
    if (err_seen != 1) fail($sformatf("write from a moved slot: %0d errors", err_seen));
    write(PORT_IT, a, 70, 0, entry_for(a, 2));
    lookup(PORT_IT, FOP_CHECK, a, 71, x);
    if (x.entry.presence != 3'd2) fail("write after move was lost");
    // moves from an empty slot and into a busy one are dropped
    move(PORT_IT, 72, 73, at_move);
    move(PORT_IT, 71, 71, at_move);
    idle(3);
    if (err_seen != 3) fail($sformatf("bad moves: %0d errors", err_seen));
    // a move and the other port's array access share a cycle
    lookup(PORT_XS, FOP_LOOKUP, b, 5, x);
    fork
      move(PORT_IT, 71, 74, at_move);
      begin
        rsp_t y;
        lookup(PORT_XS, FOP_CHECK, line(502, 1), 6, y);
        at_other = accept_cycle[PORT_XS];
      end
    join
    if (at_move != at_other)
      fail($sformatf("move accepted at %0d, lookup at %0d", at_move, at_other));
    write(PORT_IT, a, 74, 0, entry_for(a, 4));
    // a reservation over a valid line cannot be released without a write
    fill_set(503, 0);
    lookup(PORT_XS, FOP_LOOKUP, line(503, 20), 7, x);
    expect_rsp("reserve over a valid line", x, 0, 1, 0, 0, 0);
    release_pin(PORT_XS, 7);
    idle(3);
    if (err_seen != 4) fail($sformatf("release of a displacing reservation: %0d errors", err_seen));
    write(PORT_XS, line(503, 20), 7, 0, entry_for(line(503, 20), 1));
    // a reservation over an invalid way can be released
    release_pin(PORT_XS, 5);
    idle(3);
    if (err_seen != 4) fail("release of a reservation over an invalid way was refused");
    lookup(PORT_XS, FOP_CHECK, b, 5, x);
    expect_rsp("released reservation left nothing", x, 0, 0, 0, 0, 0);
    drain();
  endtask

  task automatic test_stale_tag();
    rsp_t x;
    rsp_t y;
    int set = 600;
    line_addr_t v = line(set, 0);
    line_addr_t a = line(set, 40);
    line_addr_t b = line(set, 41);
    line_addr_t w;
    fill_set(set, 0);
    // A takes V's way 0
    lookup(PORT_XS, FOP_LOOKUP, a, 1, x);
    expect_rsp("reserve over V", x, 0, 1, 0, 0, 0);
    if (!x.victim_valid || x.victim_addr != v) fail("V not reported as victim");
    // V is evicting: a check misses, a lookup misses and takes another way
    lookup(PORT_IT, FOP_CHECK, v, 50, y);
    expect_rsp("check of V", y, 0, 0, 0, 1, 0);
    lookup(PORT_IT, FOP_LOOKUP, v, 50, y);
    expect_rsp("lookup of V", y, 0, 1, 0, 1, 1);
    // A's write lands first, then V's, and neither undoes the other
    write(PORT_XS, a, 1, 0, entry_for(a, 1));
    write(PORT_IT, v, 50, 1, entry_for(v, 2));
    lookup(PORT_XS, FOP_CHECK, a, 2, x);
    expect_rsp("A after both writes", x, 1, 0, 0, 0, 0);
    lookup(PORT_IT, FOP_CHECK, v, 51, y);
    expect_rsp("V after both writes", y, 1, 0, 0, 0, 1);
    if (y.entry.presence != 3'd2) fail("V entry");
    release_pin(PORT_XS, 2);
    release_pin(PORT_IT, 51);
    // now the displaced line is written first, while B's reservation is open
    lookup(PORT_XS, FOP_LOOKUP, b, 3, x);
    if (!x.reserved || !x.victim_valid) fail("B did not displace a line");
    w = x.victim_addr;
    lookup(PORT_IT, FOP_LOOKUP, w, 52, y);
    expect_rsp("lookup of displaced W", y, 0, 1, 0, 1, -1);
    write(PORT_IT, w, 52, y.way, entry_for(w, 4));
    lookup(PORT_IT, FOP_CHECK, w, 53, y);
    expect_rsp("W hits its new way, old copy still reserved", y, 1, 0, 0, 1, -1);
    release_pin(PORT_IT, 53);
    write(PORT_XS, b, 3, x.way, entry_for(b, 1));
    lookup(PORT_XS, FOP_CHECK, b, 4, x);
    expect_rsp("B after its write", x, 1, 0, 0, 0, -1);
    lookup(PORT_IT, FOP_CHECK, w, 54, y);
    expect_rsp("W after B's write", y, 1, 0, 0, 0, -1);
    if (y.entry.presence != 3'd4) fail("W entry");
    drain();
  endtask

  task automatic test_same_set_b2b();
    rsp_t x;
    int set = 700;
    longint first;
    longint last;
    bit [FILTER_WAYS-1:0] ways;
    // two misses in consecutive cycles from both ports take different ways
    fork
      lookup(PORT_XS, FOP_LOOKUP, line(set, 1), 1, x);
      begin
        rsp_t y;
        lookup(PORT_IT, FOP_LOOKUP, line(set, 2), 50, y);
      end
    join
    if (accept_at[next_id] - accept_at[next_id - 1] != 1 && accept_at[next_id - 1] - accept_at[next_id] != 1) begin
      fail("the two misses were not accepted back to back");
    end
    if (last_rsp[1].way == last_rsp[50].way) fail("back-to-back misses share a way");
    write(PORT_XS, line(set, 1), 1, last_rsp[1].way, entry_for(line(set, 1), 1));
    write(PORT_IT, line(set, 2), 50, last_rsp[50].way, entry_for(line(set, 2), 1));

    // a stream of same-set misses, one accepted every cycle
    fill_set(set + 1, 0);
    first = next_id + 1;
    for (int i = 0; i < 16; i++) begin
      req_t r = blank_req();
      int   p = i % 2;
      int   s = (p == PORT_XS) ? i : 40 + i;
      r.id = ++next_id;
      r.op = FOP_LOOKUP;
      r.addr = line(set + 1, 16 + i);
      r.pin = PIN_W'(s);
      slot_state[s] = SLOT_WAIT;
      slot_line[s] = r.addr;
      port_q[p].push_back(r);
    end
    wait (accepted_id[0] == next_id - 1 && accepted_id[1] == next_id);
    begin
      longint lo = accept_at[first];
      longint hi = accept_at[first];
      for (longint id = first; id <= next_id; id++) begin
        if (accept_at[id] < lo) lo = accept_at[id];
        if (accept_at[id] > hi) hi = accept_at[id];
      end
      if (hi - lo != 15) fail($sformatf("16 lookups took %0d cycles", hi - lo + 1));
    end
    idle(6);
    ways = '0;
    for (int i = 0; i < 16; i++) begin
      int s = (i % 2 == PORT_XS) ? i : 40 + i;
      if (!last_rsp[s].reserved) fail($sformatf("stream lookup %0d not reserved", i));
      ways[last_rsp[s].way] = 1'b1;
    end
    if (ways != '1) fail($sformatf("stream reserved ways %b", ways));
    for (int i = 0; i < 16; i++) begin
      int s = (i % 2 == PORT_XS) ? i : 40 + i;
      write(i % 2, line(set + 1, 16 + i), s, last_rsp[s].way, entry_for(line(set + 1, 16 + i), 1));
    end
    idle(20);

    // a reservation followed in the next cycle by a check of the displaced line
    begin
      int victim = m_victim(set + 1);
      line_addr_t displaced = {m_get(set + 1, victim).tag, FILTER_SET_W'(set + 1)};
      req_t r = blank_req();
      req_t q = blank_req();
      longint at;
      int count_check;
      int count_lookup;
      r.op = FOP_LOOKUP;
      r.addr = line(set + 1, 90);
      r.pin = 7'd30;
      slot_state[30] = SLOT_WAIT;
      slot_line[30] = r.addr;
      q.op = FOP_CHECK;
      q.addr = displaced;
      q.pin = 7'd80;
      slot_state[80] = SLOT_WAIT;
      slot_line[80] = q.addr;
      count_check = rsp_count[80];
      count_lookup = rsp_count[30];
      send(PORT_XS, r, at);
      send(PORT_IT, q, first);
      if (first != at + 1) fail("reservation and check were not back to back");
      wait (rsp_count[80] != count_check && rsp_count[30] != count_lookup);
      expect_rsp("check right after the displacing reservation", last_rsp[80], 0, 0, 0, 1, 0);
      if (last_rsp[30].way != victim || last_rsp[30].victim_addr != displaced) fail("victim");
    end
    // a write and a lookup in the next cycle
    begin
      req_t r = blank_req();
      req_t q = blank_req();
      longint at;
      int count_check;
      r.op = FOP_WRITE;
      r.addr = line(set + 1, 90);
      r.pin = 7'd30;
      r.way = last_rsp[30].way;
      r.entry = entry_for(r.addr, 6);
      q.op = FOP_CHECK;
      q.addr = r.addr;
      q.pin = 7'd31;
      slot_state[31] = SLOT_WAIT;
      slot_line[31] = q.addr;
      count_check = rsp_count[31];
      send(PORT_XS, r, at);
      send(PORT_XS, q, first);
      if (first != at + 1) fail("write and check were not back to back");
      wait (rsp_count[31] != count_check);
      expect_rsp("check right after the write", last_rsp[31], 1, 0, 0, 0, last_rsp[30].way);
      if (last_rsp[31].entry.presence != 3'd6) fail("check missed the write");
    end
    drain();
  endtask

  task automatic test_retention();
    rsp_t x;
    longint fall;
    longint at;
    int way;
    idle(4);
    if (way_retain != '1) fail($sformatf("after the sweep way_retain = %b", way_retain));
    lookup(PORT_XS, FOP_LOOKUP, line(10, 1), 1, x);
    expect_rsp("reserve in sleeping way 0", x, 0, 1, 0, 0, 0);
    // the write is sent at once and must wait for the wake delay
    begin
      req_t r = blank_req();
      r.op = FOP_WRITE;
      r.addr = line(10, 1);
      r.pin = 7'd1;
      r.way = '0;
      r.entry = entry_for(line(10, 1), 1);
      send(PORT_XS, r, at);
    end
    fall = last_retain[0] + 1;
    if (at != fall + wake_delay)
      fail($sformatf("write at %0d, way woke at %0d, delay %0d", at, fall, wake_delay));
    if (way_retain[15:1] != '1) fail("upper ways woke");
    // five lines in way 0 of five sets
    for (int s = 11; s < 15; s++) begin
      install(PORT_IT, line(s, 1), 50, way);
      if (way != 0) fail("light load left way 0");
    end
    idle(2);
    if (u_dut.u_occupancy.count_q[0] != 5 || way_empty[0]) fail("way 0 count");
    // emptying the way puts it back to sleep
    for (int s = 10; s < 15; s++) begin
      filter_entry_t e = entry_for(line(s, 1), 0);
      lookup(PORT_IT, FOP_LOOKUP, line(s, 1), 51, x);
      e.valid = 1'b0;
      write(PORT_IT, line(s, 1), 51, 0, e);
    end
    idle(6);
    if (!way_empty[0] || !way_retain[0]) fail("empty way 0 not retained");
    drain();
  endtask

  task automatic test_errors();
    rsp_t x;
    int way;
    line_addr_t a = line(900, 1);
    write(PORT_XS, a, 4, 0, entry_for(a, 1));
    idle(3);
    install(PORT_XS, a, 4, way);
    lookup(PORT_XS, FOP_LOOKUP, a, 4, x);
    // wrong way
    write(PORT_XS, a, 4, 3, entry_for(a, 1));
    idle(3);
    // lookup into a busy slot gets no response
    begin
      req_t   r = blank_req();
      longint at;
      r.op   = FOP_LOOKUP;
      r.addr = line(900, 2);
      r.pin  = 7'd4;
      send(PORT_XS, r, at);
      idle(6);
    end
    write(PORT_XS, a, 4, 0, entry_for(a, 3));
    idle(3);
    if (err_seen != 3) fail($sformatf("%0d error events, 3 expected", err_seen));
    lookup(PORT_XS, FOP_CHECK, a, 5, x);
    expect_rsp("line after dropped writes", x, 1, 0, 0, 0, 0);
    if (x.entry.presence != 3'd3) fail("dropped write changed the entry");
    drain();
  endtask

  // REDUCED BUILD TEST
  // One access at a time on the small filter's xs port, answered three
  // cycles after acceptance.
  task automatic small_access(filter_op_e op, line_addr_t a, int pin, int way, filter_entry_t e,
                              output rsp_t x);
    @(negedge clk);
    small_xs.req_valid = 1'b1;
    small_xs.req_op    = op;
    small_xs.req_addr  = a;
    small_xs.req_way   = FILTER_WAY_W'(way);
    small_xs.req_entry = e;
    small_xs.req_pin   = PIN_W'(pin);
    #1;
    while (!small_xs.req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    small_xs.req_valid = 1'b0;
    x = '{default: '0};
    if (op == FOP_WRITE) return;
    repeat (RSP_LATENCY - 1) @(negedge clk);
    #1;
    if (!small_xs.rsp_valid || small_xs.rsp_pin != PIN_W'(pin)) begin
      fail($sformatf("small filter: no response for pin %0d", pin));
      return;
    end
    x.hit          = small_xs.rsp_hit;
    x.reserved     = small_xs.rsp_reserved;
    x.all_pinned   = small_xs.rsp_all_pinned;
    x.evicting     = small_xs.rsp_evicting;
    x.way          = small_xs.rsp_way;
    x.entry        = small_xs.rsp_entry;
    x.victim_valid = small_xs.rsp_victim_valid;
    x.victim_addr  = small_xs.rsp_victim_addr;
    x.victim_entry = small_xs.rsp_victim_entry;
  endtask

  task automatic small_release(int pin);
    @(negedge clk);
    small_xs.move_valid  = 1'b1;
    small_xs.move_addr   = '0;
    small_xs.move_pin    = PIN_W'(pin);
    small_xs.move_pin_to = PIN_RELEASE;
    #1;
    while (!small_xs.move_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    small_xs.move_valid = 1'b0;
  endtask

  // Seventeen lines share one small set and the upper address bits, and
  // differ only in the bits between the two set widths. Each must install
  // in its own way, hit there later, and come back whole as a victim.
  task automatic test_small_sets();
    localparam int LINES = FILTER_WAYS + 1;
    line_addr_t lines[LINES];
    int way_of[LINES];
    bit way_used[FILTER_WAYS];
    rsp_t x;
    int victim_line;

    while (!small_ready) @(posedge clk);
    for (int k = 0; k < LINES; k++) begin
      lines[k] = {FILTER_TAG_W'(32'h1234_5678 + k / 8), 7'(k * 5 + 1), SMALL_SET_W'(5)};
    end
    for (int w = 0; w < FILTER_WAYS; w++) way_used[w] = 1'b0;

    for (int k = 0; k < FILTER_WAYS; k++) begin
      small_access(FOP_LOOKUP, lines[k], k, 0, '0, x);
      if (!x.reserved || x.victim_valid) begin
        fail($sformatf("small filter: line %0d not reserved in a free way: %p", k, x));
        return;
      end
      if (way_used[x.way]) fail($sformatf("small filter: line %0d reserved a used way", k));
      way_used[x.way] = 1'b1;
      way_of[k] = int'(x.way);
      if (x.entry.tag != tag_of(lines[k])) fail("small filter: reserved entry tag");
      small_access(FOP_WRITE, lines[k], k, way_of[k], entry_for(lines[k], k % 2 + 1), x);
    end

    for (int k = 0; k < FILTER_WAYS; k++) begin
      small_access(FOP_CHECK, lines[k], k, 0, '0, x);
      if (!x.hit || int'(x.way) != way_of[k] || x.entry.tag != tag_of(lines[k]) ||
          x.entry.presence != presence_t'(k % 2 + 1)) begin
        fail($sformatf("small filter: line %0d check got %p", k, x));
      end
      small_release(k);
    end

    small_access(FOP_LOOKUP, lines[LINES-1], 0, 0, '0, x);
    if (!x.reserved || !x.victim_valid) begin
      fail($sformatf("small filter: full set gave no victim: %p", x));
      return;
    end
    victim_line = -1;
    for (int k = 0; k < FILTER_WAYS; k++) if (way_of[k] == int'(x.way)) victim_line = k;
    if (victim_line < 0 || x.victim_addr != lines[victim_line] ||
        x.victim_entry.tag != tag_of(lines[victim_line])) begin
      fail($sformatf("small filter: victim %h in way %0d, expected line %0d", x.victim_addr, x.way,
                     victim_line));
    end
    small_access(FOP_WRITE, lines[LINES-1], 0, int'(x.way), entry_for(lines[LINES-1], 1), x);
    small_access(FOP_CHECK, lines[victim_line], 1, 0, '0, x);
    if (x.hit) fail("small filter: displaced line still hits");
    small_access(FOP_CHECK, lines[LINES-1], 2, 0, '0, x);
    if (!x.hit) fail("small filter: new line does not hit");
    idle(4);
    if (small_errors != 0) fail($sformatf("small filter logged %0d errors", small_errors));
  endtask

  task automatic run_random(int cycles);
    random_on = 1'b1;
    repeat (cycles) @(negedge clk);
    random_on = 1'b0;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    next_id = 0;
    random_on = 1'b0;
    age_hook_armed = 1'b0;
    age_hook_check = -1;
    idle_percent = 10;
    random_tags = 24;
    if (!$value$plusargs("test=%s", test_name)) test_name = "hit_miss";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("wake=%d", wake_delay)) wake_delay = 8;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));
    for (int p = 0; p < PORTS; p++) accepted_id[p] = 0;
    for (int s = 0; s < PIN_SLOTS; s++) rsp_count[s] = 0;

    cfg.socket_id = '0;
    cfg.addr_map = '{default: '0};
    cfg.rotate_quantum = 16'd64;
    cfg.replay_limit = 8'd8;
    cfg.bi_pack_timeout = 8'd16;
    cfg.filter_wake_delay = 8'(wake_delay);
    cfg.standby_idle = 16'd64;
    cfg.sleep_idle = 16'd1024;
    cfg.pm_enable = 1'b0;
    cfg.group_force_on = '0;
    cfg.isolated = 1'b0;

    small_xs.req_valid = 1'b0;
    small_xs.move_valid = 1'b0;
    small_it.req_valid = 1'b0;
    small_it.move_valid = 1'b0;

    apply_reset(5);
    if (test_name != "sweep") wait_ready();

    case (test_name)
      "sweep": test_sweep();
      "hit_miss": test_hit_miss();
      "victim_order": test_victim_order();
      "pin_all": test_pin_all();
      "aging_abandon": test_aging_abandon();
      "pin_move": test_pin_move();
      "pin_record_race": test_pin_record_race();
      "stale_tag": test_stale_tag();
      "same_set_b2b": test_same_set_b2b();
      "retention", "retention_nodelay": test_retention();
      "errors": test_errors();
      "small_sets": test_small_sets();
      "random_mix", "random_mix_2": begin
        random_sets = '{3, 4, 2047};
        run_random(40000);
        if (all_pinned_seen == 0 || evicting_seen == 0 || aging_writes == 0) begin
          fail($sformatf(
               "random mix missed a case: all_pinned %0d evicting %0d aging %0d",
               all_pinned_seen,
               evicting_seen,
               aging_writes
               ));
        end
      end
      "random_light": begin
        random_sets = '{};
        for (int i = 0; i < 256; i++) random_sets.push_back((i * 37) % FILTER_SETS);
        random_tags  = 4;
        idle_percent = 60;
        run_random(30000);
      end
      "reset_traffic": begin
        random_sets = '{8, 9};
        run_random(5000);
        random_on = 1'b1;
        idle(700);
        apply_reset(3);
        random_on = 1'b0;
        wait_ready();
        run_random(5000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (err_seen != err_expected)
      fail($sformatf("%0d error events, model expects %0d", err_seen, err_expected));
    if (exp_q.size() != 0) fail($sformatf("%0d responses never came", exp_q.size()));
    $display("accepts %0d hits %0d reserved %0d all_pinned %0d evicting %0d aging %0d",
             accepts_total, hit_seen, reserved_seen, all_pinned_seen, evicting_seen, aging_writes);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
