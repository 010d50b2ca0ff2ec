// Testbench for the inbound tracker and the export snoop engine of one home bridge.
// SFX_TB_RTL_FILTER replaces the behavioral filter with rtl/sfx_sharer_filter.sv.
`ifdef SFX_TB_RTL_FILTER
module tb_inbound_rtlf;
`else
module tb_inbound;
`endif
  import sfx_pkg::*;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, KNOBS
  // ---------------------------------------------------------------------------
  localparam int SOCKETS = 2;
  localparam socket_t HOME = 2'd0;  // socket of the bridge under test
  localparam socket_t REMOTE = 2'd1;
  localparam node_t HOME_NODE = 5'd16;
  localparam int WATCHDOG = 200000;
  localparam int FILTER_SWEEP = 40;  // cycles before the filter model is ready

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  string test_name;
  int seed = 1;
  int backpressure = 0;  // percent of cycles a DUT output is not taken
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test %s did not finish in %0d cycles", test_name, WATCHDOG);
    end
  end

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // INTERFACES AND DUT
  // ---------------------------------------------------------------------------
  sfx_cfg_if cfg (.clk(clk), .rst_n(rst_n));

  sfx_stream_if #(.T(link_msg_t)) ls_it_req (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_msg_t)) ls_it_snp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_msg_t)) ls_it_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_dat_t)) ls_it_dat (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_msg_t)) it_ls_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_dat_t)) it_ls_dat (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_req_t)) it_fp_req (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_snp_t)) it_fp_snp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_rsp_t)) it_fp_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_dat_t)) it_fp_dat (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_rsp_t)) fp_it_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_dat_t)) fp_it_dat (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_snp_t)) fp_xs_snp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_rsp_t)) fp_xs_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_req_t)) xs_fp_req (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_rsp_t)) xs_fp_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(fab_dat_t)) xs_fp_dat (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_msg_t)) xs_ls_snp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_msg_t)) ls_xs_rsp (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(link_dat_t)) ls_xs_dat (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(self_snoop_done_t)) xs_it_done (.clk(clk), .rst_n(rst_n));
  sfx_stream_if #(.T(self_snoop_data_t)) it_xs_data (.clk(clk), .rst_n(rst_n));
  sfx_filter_if filter_xs (.clk(clk), .rst_n(rst_n));
  sfx_filter_if filter_it (.clk(clk), .rst_n(rst_n));
  sfx_search_if xs_search (.clk(clk), .rst_n(rst_n));
  sfx_search_if ot_search (.clk(clk), .rst_n(rst_n));

  logic [0:0] link_usable;
  logic filter_ready;
  logic [GROUPS-1:0] group_req;
  logic [GROUPS-1:0] group_clk;
  logic [MAX_SOCKETS-1:0] req_credit_return;
  logic [MAX_SOCKETS-1:0] snp_credit_return;
  err_event_t err_it[6];  // one per error condition of each unit
  err_event_t err_xs[5];
  logic [MAX_SOCKETS-1:0] xs_answer_owed;  // snoop answers owed, by holder socket

  for (genvar g = 0; g < GROUPS; g++) begin : g_gate
    sfx_clock_gate u_gate (
        .clk    (clk),
        .en     (group_req[g]),
        .test_en(1'b0),
        .gclk   (group_clk[g])
    );
  end

  sfx_in_tracker #(
      .SOCKETS(SOCKETS)
  ) u_in_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg.user),
      .link_usable      (link_usable),
      .filter_ready     (filter_ready),
      .group_req        (group_req),
      .group_clk        (group_clk),
      .link_req_in      (ls_it_req.dst),
      .link_snp_in      (ls_it_snp.dst),
      .link_rsp_in      (ls_it_rsp.dst),
      .link_dat_in      (ls_it_dat.dst),
      .link_rsp         (it_ls_rsp.src),
      .link_dat         (it_ls_dat.src),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .fab_req_out      (it_fp_req.src),
      .fab_snp_out      (it_fp_snp.src),
      .fab_rsp_out      (it_fp_rsp.src),
      .fab_dat_out      (it_fp_dat.src),
      .fab_rsp_in       (fp_it_rsp.dst),
      .fab_dat_in       (fp_it_dat.dst),
      .filter           (filter_it.client),
      .xs_search        (xs_search.requester),
      .ot_search        (ot_search.requester),
      .self_snoop_done  (xs_it_done.dst),
      .self_snoop_data  (it_xs_data.src),
      .err              (err_it)
  );

  sfx_export_snoop #(
      .SOCKETS(SOCKETS)
  ) u_export_snoop (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.user),
      .link_usable    (link_usable),
      .filter_ready   (filter_ready),
      .fab_snp_in     (fp_xs_snp.dst),
      .fab_rsp_in     (fp_xs_rsp.dst),
      .fab_req_out    (xs_fp_req.src),
      .fab_rsp_out    (xs_fp_rsp.src),
      .fab_dat_out    (xs_fp_dat.src),
      .link_snp       (xs_ls_snp.src),
      .link_rsp_in    (ls_xs_rsp.dst),
      .link_dat_in    (ls_xs_dat.dst),
      .filter         (filter_xs.client),
      .search         (xs_search.responder),
      .self_snoop_done(xs_it_done.src),
      .self_snoop_data(it_xs_data.dst),
      .answer_owed    (xs_answer_owed),
      .err            (err_xs)
  );

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  // Lines below 256 MiB are homed here, the next 256 MiB on the remote socket.
  localparam line_addr_t REMOTE_HOMED = line_addr_t'(64'h0100) << 14;

  initial begin
    cfg.socket_id = HOME;
    cfg.isolated = 1'b0;
    cfg.rotate_quantum = 16'd64;
    cfg.replay_limit = 8'd8;
    cfg.bi_pack_timeout = 8'd16;
    cfg.filter_wake_delay = 8'd8;
    cfg.standby_idle = 16'd64;
    cfg.sleep_idle = 16'd1024;
    cfg.pm_enable = 1'b0;
    cfg.group_force_on = '0;
    for (int r = 0; r < ADDR_RANGES; r++) begin
      cfg.addr_map[r] = '0;
    end
    cfg.addr_map[0] = '{valid: 1'b1, home: HOME, base: 28'h0, limit: 28'h0FF};
    cfg.addr_map[1] = '{valid: 1'b1, home: REMOTE, base: 28'h100, limit: 28'h1FF};
    link_usable = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // LINE VALUES
  // ---------------------------------------------------------------------------
  // A line value is a 64-bit token; every beat carries it with the line and beat.
  longint unsigned ref_value[line_addr_t];  // last written value, the reference
  longint unsigned home_mem[line_addr_t];  // memory of the home agent

  function automatic longint unsigned initial_value(line_addr_t a);
    return 64'h1000_0000_0000_0000 | 64'(a);
  endfunction

  function automatic longint unsigned ref_of(line_addr_t a);
    return ref_value.exists(a) ? ref_value[a] : initial_value(a);
  endfunction

  function automatic longint unsigned mem_of(line_addr_t a);
    return home_mem.exists(a) ? home_mem[a] : initial_value(a);
  endfunction

  function automatic beat_t make_beat(longint unsigned value, line_addr_t a, logic b);
    return {value, 64'(a), 64'(b), 64'h5AFE_CAFE_0000_0000 ^ value};
  endfunction

  function automatic longint unsigned beat_value(beat_t d);
    return d[255:192];
  endfunction

  // ---------------------------------------------------------------------------
  // SHARER FILTER MODEL
  // ---------------------------------------------------------------------------
  // Written from the filter rules of the decisions memo: lookups ignore a tag
  // match in a way reserved for another line, victims come from unpinned ways
  // (lowest invalid, then lowest with nru clear, then lowest), writes release
  // the pin. The array is updated at acceptance and the answer is returned
  // three cycles later. The nru clearing pass is not modeled.
  filter_entry_t farray[int];
  logic pin_valid[PIN_SLOTS];
  int pin_set[PIN_SLOTS];
  int pin_way[PIN_SLOTS];
  logic [FILTER_TAG_W-1:0] pin_tag[PIN_SLOTS];
  bit filter_hold_it = 0;  // hold the inbound client off
  bit filter_hold_xs = 0;
  logic filter_rr = 1'b0;
  int filter_accepts = 0;
  int it_filter_accepts = 0;

  typedef struct packed {
    logic valid;
    logic [PIN_W-1:0] pin;
    logic hit;
    logic reserved;
    logic all_pinned;
    logic evicting;
    logic [FILTER_WAY_W-1:0] way;
    filter_entry_t entry;
    logic victim_valid;
    line_addr_t victim_addr;
    filter_entry_t victim_entry;
  } frsp_t;

  frsp_t pipe_xs[3];
  frsp_t pipe_it[3];

`ifdef SFX_TB_RTL_FILTER
  // the RTL filter's rows, read through the macro models
  filter_entry_t rtl_row[FILTER_WAYS][FILTER_SETS];

  for (genvar w = 0; w < FILTER_WAYS; w++) begin : g_rtl_way
    always @(posedge clk) begin
      rtl_row[w] = u_filter.g_way[w].u_ram.g_macro.g_column[0].g_2048x39.u_macro.mem;
    end
  end

  function automatic filter_entry_t fread(int set, int way);
    return u_filter.way_retain[way] ? '0 : rtl_row[way][set];
  endfunction
`else
  function automatic filter_entry_t fread(int set, int way);
    return farray.exists(set * FILTER_WAYS + way) ? farray[set*FILTER_WAYS+way] : '0;
  endfunction
`endif

  function automatic bit way_pinned(int set, int way);
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (pin_valid[s] && pin_set[s] == set && pin_way[s] == way) return 1;
    end
    return 0;
  endfunction

  function automatic bit reserved_for_other(int set, int way, logic [FILTER_TAG_W-1:0] tag);
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (pin_valid[s] && pin_set[s] == set && pin_way[s] == way && pin_tag[s] != tag) return 1;
    end
    return 0;
  endfunction

  function automatic frsp_t filter_access(filter_op_e op, line_addr_t addr, int pin);
    frsp_t r;
    int set;
    logic [FILTER_TAG_W-1:0] tag;
    int victim;
    r = '0;
    r.valid = 1'b1;
    r.pin = PIN_W'(pin);
    set = int'(addr[FILTER_SET_W-1:0]);
    tag = addr[LINE_W-1:FILTER_SET_W];
    for (int w = 0; w < FILTER_WAYS; w++) begin
      filter_entry_t e = fread(set, w);
      if (e.valid && e.tag == tag) begin
        if (reserved_for_other(set, w, tag)) r.evicting = 1'b1;
        else begin
          r.hit = 1'b1;
          r.way = FILTER_WAY_W'(w);
          r.entry = e;
        end
      end
    end
    if (r.hit) begin
      pin_valid[pin] = 1'b1;
      pin_set[pin] = set;
      pin_way[pin] = int'(r.way);
      pin_tag[pin] = tag;
    end else if (op == FOP_LOOKUP) begin
      victim = -1;
      for (int w = FILTER_WAYS - 1; w >= 0; w--)
      if (!way_pinned(set, w) && !fread(set, w).valid) victim = w;
      if (victim < 0)
        for (int w = FILTER_WAYS - 1; w >= 0; w--)
        if (!way_pinned(set, w) && !fread(set, w).nru) victim = w;
      if (victim < 0)
        for (int w = FILTER_WAYS - 1; w >= 0; w--) if (!way_pinned(set, w)) victim = w;
      if (victim < 0) r.all_pinned = 1'b1;
      else begin
        filter_entry_t old = fread(set, victim);
        r.reserved = 1'b1;
        r.way = FILTER_WAY_W'(victim);
        r.entry = '0;
        r.entry.tag = tag;
        if (old.valid && !(old.tag == tag)) begin
          r.victim_valid = 1'b1;
          r.victim_addr = {old.tag, FILTER_SET_W'(set)};
          r.victim_entry = old;
        end
        pin_valid[pin] = 1'b1;
        pin_set[pin] = set;
        pin_way[pin] = victim;
        pin_tag[pin] = tag;
      end
    end
    return r;
  endfunction

  function automatic void filter_write(line_addr_t addr, int way, filter_entry_t e, int pin);
    int set = int'(addr[FILTER_SET_W-1:0]);
    farray[set*FILTER_WAYS+way] = e;
    pin_valid[pin] = 1'b0;
  endfunction

  logic xs_grant;
  logic it_grant;
  logic xs_move_grant;
  logic it_move_grant;
  logic hold_it_q = 1'b0;
  logic hold_xs_q = 1'b0;

  // knobs reach the DUT through flops so that a test never races the clock edge
  always @(posedge clk) begin
    hold_it_q <= filter_hold_it;
    hold_xs_q <= filter_hold_xs;
  end

`ifdef SFX_TB_RTL_FILTER
  // The hold knobs sit between the DUT clients and the filter ports.
  sfx_filter_if filter_xs_port (.clk(clk), .rst_n(rst_n));
  sfx_filter_if filter_it_port (.clk(clk), .rst_n(rst_n));
  err_event_t err_filter[3];
  logic [FILTER_WAYS-1:0] way_empty;
  logic [FILTER_WAYS-1:0] way_retain;

`define TB_FILTER_SHIM(client, port, hold) \
  assign port.req_valid = client.req_valid && !hold; \
  assign client.req_ready = port.req_ready && !hold; \
  assign port.req_op = client.req_op; \
  assign port.req_addr = client.req_addr; \
  assign port.req_way = client.req_way; \
  assign port.req_entry = client.req_entry; \
  assign port.req_pin = client.req_pin; \
  assign port.move_valid = client.move_valid && !hold; \
  assign client.move_ready = port.move_ready && !hold; \
  assign port.move_addr = client.move_addr; \
  assign port.move_pin = client.move_pin; \
  assign port.move_pin_to = client.move_pin_to; \
  assign client.rsp_valid = port.rsp_valid; \
  assign client.rsp_pin = port.rsp_pin; \
  assign client.rsp_hit = port.rsp_hit; \
  assign client.rsp_reserved = port.rsp_reserved; \
  assign client.rsp_all_pinned = port.rsp_all_pinned; \
  assign client.rsp_evicting = port.rsp_evicting; \
  assign client.rsp_way = port.rsp_way; \
  assign client.rsp_entry = port.rsp_entry; \
  assign client.rsp_victim_valid = port.rsp_victim_valid; \
  assign client.rsp_victim_addr = port.rsp_victim_addr; \
  assign client.rsp_victim_entry = port.rsp_victim_entry;

  `TB_FILTER_SHIM(filter_xs, filter_xs_port, hold_xs_q)
  `TB_FILTER_SHIM(filter_it, filter_it_port, hold_it_q)
  `undef TB_FILTER_SHIM

  sfx_sharer_filter u_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .xs        (filter_xs_port.server),
      .it        (filter_it_port.server),
      .ready     (filter_ready),
      .way_empty (way_empty),
      .way_retain(way_retain),
      .err       (err_filter)
  );

  always @(posedge clk) begin
    foreach (err_filter[e]) begin
      if (rst_n && err_filter[e].valid) begin
        fail($sformatf("filter reported error %s", err_filter[e].code.name()));
      end
    end
    if (rst_n && filter_xs.req_valid && filter_xs.req_ready) filter_accepts++;
    if (rst_n && filter_xs.move_valid && filter_xs.move_ready) filter_accepts++;
    if (rst_n && filter_it.req_valid && filter_it.req_ready) begin
      filter_accepts++;
      it_filter_accepts++;
    end
    if (rst_n && filter_it.move_valid && filter_it.move_ready) begin
      filter_accepts++;
      it_filter_accepts++;
    end
  end
`else
  always_comb begin
    xs_grant = filter_ready && !hold_xs_q && filter_xs.req_valid &&
               (filter_rr == 1'b0 || !filter_it.req_valid || hold_it_q);
    it_grant = filter_ready && !hold_it_q && filter_it.req_valid && !xs_grant;
    filter_xs.req_ready = xs_grant;
    filter_it.req_ready = it_grant;
    // one move per cycle beside the array access, as in the RTL filter
    xs_move_grant = filter_ready && !hold_xs_q && filter_xs.move_valid;
    it_move_grant = filter_ready && !hold_it_q && filter_it.move_valid && !xs_move_grant;
    filter_xs.move_ready = xs_move_grant;
    filter_it.move_ready = it_move_grant;
  end

  task automatic filter_serve(input logic valid, input filter_op_e op, input line_addr_t addr,
                              input logic [FILTER_WAY_W-1:0] way, input filter_entry_t entry,
                              input logic [PIN_W-1:0] pin, output frsp_t r);
    r = '0;
    if (!valid) return;
    filter_accepts++;
    unique case (op)
      FOP_LOOKUP, FOP_CHECK: begin
        // the filter drops a lookup into a slot that is still pinned, without a response
        if (pin_valid[pin]) fail($sformatf("filter lookup into pin %0d that is still held", pin));
        r = filter_access(op, addr, int'(pin));
      end
      FOP_WRITE: begin
        if (!pin_valid[pin]) fail($sformatf("filter write with pin %0d not held", pin));
        else if (pin_way[pin] != int'(way) || pin_set[pin] != int'(addr[FILTER_SET_W-1:0]))
          fail($sformatf("filter write of pin %0d to a way it does not hold", pin));
        filter_write(addr, int'(way), entry, int'(pin));
      end
      default: fail($sformatf("filter request with op %s", op.name()));
    endcase
  endtask

  task automatic move_serve(input logic valid, input logic [PIN_W-1:0] pin,
                            input logic [PIN_W-1:0] pin_to);
    if (!valid) return;
    filter_accepts++;
    if (!pin_valid[pin]) fail($sformatf("filter move of pin %0d not held", pin));
    if (pin_to == PIN_RELEASE) begin
      pin_valid[pin] = 1'b0;
      return;
    end
    if (pin_valid[pin_to]) fail($sformatf("filter move into pin %0d that is held", pin_to));
    pin_valid[pin_to] = pin_valid[pin];
    pin_set[pin_to] = pin_set[pin];
    pin_way[pin_to] = pin_way[pin];
    pin_tag[pin_to] = pin_tag[pin];
    pin_valid[pin] = 1'b0;
  endtask

  always @(posedge clk) begin
    frsp_t rx;
    frsp_t ri;
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) begin
        pipe_xs[s] <= '0;
        pipe_it[s] <= '0;
      end
    end else begin
      if (filter_xs.req_valid && filter_it.req_valid) filter_rr <= !filter_rr;
      move_serve(xs_move_grant, filter_xs.move_pin, filter_xs.move_pin_to);
      if (it_move_grant) it_filter_accepts++;
      move_serve(it_move_grant, filter_it.move_pin, filter_it.move_pin_to);
      filter_serve(xs_grant, filter_xs.req_op, filter_xs.req_addr, filter_xs.req_way,
                   filter_xs.req_entry, filter_xs.req_pin, rx);
      if (it_grant) it_filter_accepts++;
      filter_serve(it_grant, filter_it.req_op, filter_it.req_addr, filter_it.req_way,
                   filter_it.req_entry, filter_it.req_pin, ri);
      pipe_xs[2] <= pipe_xs[1];
      pipe_xs[1] <= pipe_xs[0];
      pipe_xs[0] <= rx;
      pipe_it[2] <= pipe_it[1];
      pipe_it[1] <= pipe_it[0];
      pipe_it[0] <= ri;
    end
  end

  assign filter_xs.rsp_valid = pipe_xs[2].valid;
  assign filter_xs.rsp_pin = pipe_xs[2].pin;
  assign filter_xs.rsp_hit = pipe_xs[2].hit;
  assign filter_xs.rsp_reserved = pipe_xs[2].reserved;
  assign filter_xs.rsp_all_pinned = pipe_xs[2].all_pinned;
  assign filter_xs.rsp_evicting = pipe_xs[2].evicting;
  assign filter_xs.rsp_way = pipe_xs[2].way;
  assign filter_xs.rsp_entry = pipe_xs[2].entry;
  assign filter_xs.rsp_victim_valid = pipe_xs[2].victim_valid;
  assign filter_xs.rsp_victim_addr = pipe_xs[2].victim_addr;
  assign filter_xs.rsp_victim_entry = pipe_xs[2].victim_entry;
  assign filter_it.rsp_valid = pipe_it[2].valid;
  assign filter_it.rsp_pin = pipe_it[2].pin;
  assign filter_it.rsp_hit = pipe_it[2].hit;
  assign filter_it.rsp_reserved = pipe_it[2].reserved;
  assign filter_it.rsp_all_pinned = pipe_it[2].all_pinned;
  assign filter_it.rsp_evicting = pipe_it[2].evicting;
  assign filter_it.rsp_way = pipe_it[2].way;
  assign filter_it.rsp_entry = pipe_it[2].entry;
  assign filter_it.rsp_victim_valid = pipe_it[2].victim_valid;
  assign filter_it.rsp_victim_addr = pipe_it[2].victim_addr;
  assign filter_it.rsp_victim_entry = pipe_it[2].victim_entry;
`endif

  // filter entry of a line as the model holds it, ignoring reservations
  function automatic filter_entry_t filter_lookup_line(line_addr_t a, output bit found);
    int set = int'(a[FILTER_SET_W-1:0]);
    found = 0;
    for (int w = 0; w < FILTER_WAYS; w++) begin
      filter_entry_t e = fread(set, w);
      if (e.valid && e.tag == a[LINE_W-1:FILTER_SET_W]) begin
        found = 1;
        return e;
      end
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // STREAM HELPERS
  // ---------------------------------------------------------------------------
  link_msg_t q_it_req[$];
  link_msg_t q_it_snp[$];
  link_msg_t q_it_rsp[$];
  link_dat_t q_it_dat[$];
  link_msg_t q_xs_rsp[$];
  link_dat_t q_xs_dat[$];
  fab_rsp_t q_fp_it_rsp[$];
  longint unsigned snoop_answered[line_addr_t];  // combined response of a bridge snoop taken
  fab_dat_t q_fp_it_dat[$];
  fab_snp_t q_fp_xs_snp[$];
  fab_rsp_t q_fp_xs_rsp[$];
  int req_credits = 0;
  int snp_credits = 0;
  bit hold_requests = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ls_it_req.valid <= 1'b0;
      ls_it_snp.valid <= 1'b0;
      ls_it_rsp.valid <= 1'b0;
      ls_it_dat.valid <= 1'b0;
      ls_xs_rsp.valid <= 1'b0;
      ls_xs_dat.valid <= 1'b0;
      fp_it_rsp.valid <= 1'b0;
      fp_it_dat.valid <= 1'b0;
      fp_xs_snp.valid <= 1'b0;
      fp_xs_rsp.valid <= 1'b0;
      req_credits = link_req_credits(SOCKETS);
      snp_credits = link_snp_credits(SOCKETS);
    end else begin
      if (req_credit_return[REMOTE]) req_credits++;
      if (snp_credit_return[REMOTE]) snp_credits++;
      if (req_credit_return[HOME] || snp_credit_return[HOME])
        fail("credit returned to the bridge's own socket");
      // link side, one message a cycle per channel
      if (ls_it_req.valid && ls_it_req.ready) void'(q_it_req.pop_front());
      if (q_it_req.size() > 0 && !hold_requests && (ls_it_req.valid && !ls_it_req.ready ? 1 : req_credits > 0)) begin
        if (!(ls_it_req.valid && !ls_it_req.ready)) req_credits--;
        ls_it_req.valid <= 1'b1;
        ls_it_req.data <= q_it_req[0];
      end else ls_it_req.valid <= 1'b0;
      if (ls_it_snp.valid && ls_it_snp.ready) void'(q_it_snp.pop_front());
      if (q_it_snp.size() > 0 && (ls_it_snp.valid && !ls_it_snp.ready ? 1 : snp_credits > 0)) begin
        if (!(ls_it_snp.valid && !ls_it_snp.ready)) snp_credits--;
        ls_it_snp.valid <= 1'b1;
        ls_it_snp.data <= q_it_snp[0];
      end else ls_it_snp.valid <= 1'b0;
      if (ls_it_rsp.valid) void'(q_it_rsp.pop_front());
      ls_it_rsp.valid <= q_it_rsp.size() > (ls_it_rsp.valid ? 0 : 0);
      if (q_it_rsp.size() > 0) ls_it_rsp.data <= q_it_rsp[0];
      if (ls_it_dat.valid) void'(q_it_dat.pop_front());
      ls_it_dat.valid <= q_it_dat.size() > 0;
      if (q_it_dat.size() > 0) ls_it_dat.data <= q_it_dat[0];
      if (ls_xs_rsp.valid) void'(q_xs_rsp.pop_front());
      ls_xs_rsp.valid <= q_xs_rsp.size() > 0;
      if (q_xs_rsp.size() > 0) ls_xs_rsp.data <= q_xs_rsp[0];
      if (ls_xs_dat.valid) void'(q_xs_dat.pop_front());
      ls_xs_dat.valid <= q_xs_dat.size() > 0;
      if (q_xs_dat.size() > 0) ls_xs_dat.data <= q_xs_dat[0];
      // fabric side
      if (fp_it_rsp.valid && fp_it_rsp.ready && fp_it_rsp.data.tag[7:6] == 2'(TAG_SNP))
        snoop_answered[fp_it_rsp.data.addr] = cycle;
      if (fp_it_dat.valid && fp_it_dat.ready && fp_it_dat.data.tag[7:6] == 2'(TAG_SNP) &&
          fp_it_dat.data.beat)
        snoop_answered[fp_it_dat.data.addr] = cycle;
      if (fp_it_rsp.valid && fp_it_rsp.ready) void'(q_fp_it_rsp.pop_front());
      fp_it_rsp.valid <= q_fp_it_rsp.size() > 0;
      if (q_fp_it_rsp.size() > 0) fp_it_rsp.data <= q_fp_it_rsp[0];
      if (fp_it_dat.valid && fp_it_dat.ready) void'(q_fp_it_dat.pop_front());
      fp_it_dat.valid <= q_fp_it_dat.size() > 0;
      if (q_fp_it_dat.size() > 0) fp_it_dat.data <= q_fp_it_dat[0];
      if (fp_xs_snp.valid && fp_xs_snp.ready) void'(q_fp_xs_snp.pop_front());
      fp_xs_snp.valid <= q_fp_xs_snp.size() > 0;
      if (q_fp_xs_snp.size() > 0) fp_xs_snp.data <= q_fp_xs_snp[0];
      if (fp_xs_rsp.valid && fp_xs_rsp.ready) void'(q_fp_xs_rsp.pop_front());
      fp_xs_rsp.valid <= q_fp_xs_rsp.size() > 0;
      if (q_fp_xs_rsp.size() > 0) fp_xs_rsp.data <= q_fp_xs_rsp[0];
    end
  end

  // The NBA of a pop and the next push land in the same edge, so a queue head
  // is presented from the cycle after it is pushed and removed when taken.

  // ready of the DUT outputs, with optional random backpressure
  bit local_snoop_stall = 0;  // the fabric takes a bridge snoop one cycle in eight
  bit home_rsp_stall = 0;  // the fabric takes no bridge response
  bit link_dat_full = 0;  // the link's data queue takes nothing
  always @(posedge clk) begin
    it_ls_rsp.ready <= ($urandom_range(99) >= backpressure);
    it_ls_dat.ready <= !link_dat_full && ($urandom_range(99) >= backpressure);
    it_fp_req.ready <= ($urandom_range(99) >= backpressure);
    it_fp_snp.ready <= local_snoop_stall ? (cycle % 8 == 7) :
        ($urandom_range(99) >= backpressure);
    it_fp_rsp.ready <= !home_rsp_stall && ($urandom_range(99) >= backpressure);
    it_fp_dat.ready <= ($urandom_range(99) >= backpressure);
    xs_fp_req.ready <= ($urandom_range(99) >= backpressure);
    xs_fp_rsp.ready <= ($urandom_range(99) >= backpressure);
    xs_fp_dat.ready <= ($urandom_range(99) >= backpressure);
    xs_ls_snp.ready <= ($urandom_range(99) >= backpressure);
  end

  // ---------------------------------------------------------------------------
  // REMOTE SOCKET MODEL
  // ---------------------------------------------------------------------------
  // The remote socket is one aggregate cache per line (I, S, E, O, M) and an
  // outbound table of requests identified by their tag index.
  typedef enum int {
    R_FREE,
    R_READ,
    R_WB_SENT,  // waiting for WB_PULL or WB_COMP
    R_WB_DATA_SENT
  } rkind_e;

  typedef struct {
    rkind_e kind;
    line_addr_t addr;
    bit own;
    bit got_data;
    int beats;
    longint unsigned value;
    grant_e grant;
    bit stale;  // a snoop took the writeback data
    bit wb_comp;
    bit err_comp;
    int order;
  } rctx_t;

  rctx_t rctx[64];
  moesi_e rstate[line_addr_t];
  longint unsigned rvalue[line_addr_t];
  int r_snoop_delay = 4;
  int r_ack_delay = 3;
  bit r_hold_snoops = 0;
  bit r_hold_acks = 0;
  int r_completions[$];  // tag indices in completion order
  int r_order = 0;
  int snoops_seen = 0;
  int snoops_to_evict = 0;
  int snoop_data_replies = 0;
  int it_link_flits = 0;

  typedef struct {
    longint due;
    link_msg_t msg;
  } timed_msg_t;
  timed_msg_t r_snoop_q[$];
  timed_msg_t r_ack_q[$];

  function automatic moesi_e rst_of(line_addr_t a);
    return rstate.exists(a) ? rstate[a] : ST_I;
  endfunction

  function automatic int r_alloc();
    for (int e = 0; e < 64; e++) if (rctx[e].kind == R_FREE) return e;
    return -1;
  endfunction

  task automatic r_read(line_addr_t a, bit own, output int e);
    link_msg_t m;
    e = r_alloc();
    if (e < 0) $fatal(1, "remote model out of tags");
    rctx[e] = '{kind: R_READ, addr: a, own: own, got_data: 0, beats: 0, value: 0, grant: GRANT_S,
                stale: 0, wb_comp: 0, err_comp: 0, order: r_order++};
    m = '0;
    m.socket = REMOTE;
    m.vc = VC_REQ;
    m.op = own ? OP_W'(LREQ_RD_OWN) : OP_W'(LREQ_RD_SHARED);
    m.addr = a;
    m.src_tag = '{space: TAG_OUT, index: ENTRY_W'(e)};
    q_it_req.push_back(m);
  endtask

  task automatic r_writeback(line_addr_t a, output int e);
    link_msg_t m;
    moesi_e st = rst_of(a);
    e = r_alloc();
    if (e < 0) $fatal(1, "remote model out of tags");
    rctx[e] = '{kind: R_WB_SENT, addr: a, own: 0, got_data: 0, beats: 0,
                value: rvalue.exists(a) ? rvalue[a] : ref_of(a), grant: GRANT_S,
                stale: 0, wb_comp: 0, err_comp: 0, order: r_order++};
    // the writing cache drops the line, a sharer beside an O line stays
    rstate[a] = (st == ST_O) ? ST_S : ST_I;
    m = '0;
    m.socket = REMOTE;
    m.vc = VC_REQ;
    m.op = OP_W'(LREQ_WB);
    m.addr = a;
    m.src_tag = '{space: TAG_OUT, index: ENTRY_W'(e)};
    q_it_req.push_back(m);
  endtask

  function automatic int r_wb_for(line_addr_t a);
    for (int e = 0; e < 64; e++)
    if (rctx[e].kind == R_WB_SENT && rctx[e].addr == a && !rctx[e].stale) return e;
    return -1;
  endfunction

  task automatic r_send_data(tag_t tag, logic [1:0] meta, longint unsigned value, line_addr_t a,
                             bit to_export);
    for (int b = 0; b < 2; b++) begin
      link_dat_t d;
      d.socket = REMOTE;
      d.tag = tag;
      d.beat = 1'(b);
      d.meta = meta;
      d.data = make_beat(value, a, 1'(b));
      if (to_export) q_xs_dat.push_back(d);
      else q_it_dat.push_back(d);
    end
  endtask

  task automatic r_answer_snoop(link_msg_t s);
    link_msg_t r;
    int e;
    moesi_e st;
    bit data;
    logic [1:0] meta;
    longint unsigned v;
    bit to_export;
    st = rst_of(s.addr);
    data = 0;
    v = rvalue.exists(s.addr) ? rvalue[s.addr] : ref_of(s.addr);
    r = '0;
    r.socket = REMOTE;
    r.vc = VC_RSP;
    r.addr = s.addr;
    r.src_tag = '0;
    r.dst_tag = s.src_tag;
    e = r_wb_for(s.addr);
    if (e >= 0 && rctx[e].kind == R_WB_SENT) begin
      // the writeback buffer answers and the writeback turns stale
      data = 1;
      v = rctx[e].value;
      meta = DMETA_SNP_I;
      rctx[e].stale = 1;
      if (s.op == OP_W'(LSNP_INV)) rstate[s.addr] = ST_I;
    end else if (s.op == OP_W'(LSNP_SHARED)) begin
      unique case (st)
        ST_M, ST_O: begin
          data = 1;
          meta = DMETA_SNP_S;
          rstate[s.addr] = ST_O;
        end
        ST_E, ST_S: begin
          r.op = OP_W'(LRSP_SNP_S);
          rstate[s.addr] = ST_S;
        end
        default: r.op = OP_W'(LRSP_SNP_I);
      endcase
    end else begin
      if (st == ST_M || st == ST_O) begin
        data = 1;
        meta = DMETA_SNP_I;
      end else r.op = OP_W'(LRSP_SNP_I);
      rstate[s.addr] = ST_I;
    end
    to_export = s.src_tag.space != TAG_IN;
    if (data) begin
      snoop_data_replies++;
      r_send_data(s.src_tag, meta, v, s.addr, to_export);
    end else q_xs_rsp.push_back(r);
  endtask

  // link messages from the bridge to the remote socket
  always @(posedge clk) begin
    if (rst_n) begin
      if (xs_ls_snp.valid && xs_ls_snp.ready) begin
        automatic link_msg_t s = xs_ls_snp.data;
        snoops_seen++;
        if (s.src_tag.space == TAG_EVICT) snoops_to_evict++;
        if (s.socket != REMOTE) fail("snoop sent to a socket that is not remote");
        if (s.vc != VC_SNP) fail("snoop on a wrong VC");
        r_snoop_q.push_back('{due: cycle + r_snoop_delay, msg: s});
      end
      if (!r_hold_snoops && r_snoop_q.size() > 0 && r_snoop_q[0].due <= cycle) begin
        r_answer_snoop(r_snoop_q[0].msg);
        void'(r_snoop_q.pop_front());
      end
      if (!r_hold_acks && r_ack_q.size() > 0 && r_ack_q[0].due <= cycle) begin
        q_it_rsp.push_back(r_ack_q[0].msg);
        void'(r_ack_q.pop_front());
      end
      if (it_ls_rsp.valid && it_ls_rsp.ready) it_link_flits++;
      if (it_ls_dat.valid && it_ls_dat.ready) it_link_flits++;
      if (it_ls_rsp.valid && it_ls_rsp.ready) r_take_rsp(it_ls_rsp.data);
      if (it_ls_dat.valid && it_ls_dat.ready) r_take_dat(it_ls_dat.data);
    end
  end

  // ANSWERS OWED BY THE REMOTE
  // While the remote model holds a snoop it has not answered, the export
  // engine must flag an answer owed by the remote socket. The flag may trail
  // the snoop by its own register, so a hold counts from its third cycle.
  int owed_run = 0;
  int owed_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_run <= 0;
    end else begin
      owed_run <= (r_snoop_q.size() > 0 && link_usable[0] && !cfg.isolated) ? owed_run + 1 : 0;
      if (owed_run >= 2) begin
        owed_checked++;
        if (!xs_answer_owed[REMOTE]) fail("remote holds a snoop, no answer owed flag");
      end
      for (int s = 0; s < MAX_SOCKETS; s++) begin
        if (socket_t'(s) != REMOTE && xs_answer_owed[s])
          fail($sformatf("answer owed flag for socket %0d, which holds nothing", s));
      end
    end
  end

  int remote_snoop_replies = 0;
  link_msg_t remote_snoop_reply_msgs[$];
  link_dat_t remote_snoop_reply_data[$];
  int err_comp_seen = 0;

  task automatic r_take_rsp(link_msg_t m);
    int e = int'(m.dst_tag.index);
    if (m.socket != REMOTE) fail("link response to a wrong socket");
    if (m.poison != (m.op inside {OP_W'(LRSP_SNP_POISON), OP_W'(LRSP_ERR_COMP)}))
      fail($sformatf("link response op %0d with poison %0d", m.op, m.poison));
    if (m.op == OP_W'(LRSP_ERR_COMP) && m.src_tag != '0)
      fail($sformatf("LRSP_ERR_COMP with src_tag %h, expected zero", m.src_tag));
    unique case (link_rsp_op_e'(m.op))
      LRSP_SNP_I, LRSP_SNP_S, LRSP_SNP_POISON: begin
        logic [1:0] state = (link_rsp_op_e'(m.op) == LRSP_SNP_S) ? 2'(SNPST_S) : 2'(SNPST_I);
        if (m.state != state) fail($sformatf("snoop response op %0d with state %0d", m.op, m.state));
        if (m.poison != (link_rsp_op_e'(m.op) == LRSP_SNP_POISON)) fail("snoop response poison wrong");
        remote_snoop_replies++;
        remote_snoop_reply_msgs.push_back(m);
      end
      LRSP_ERR_COMP: begin
        err_comp_seen++;
        if (rctx[e].kind == R_FREE) fail("error completion for a free tag");
        rctx[e].err_comp = 1;
        r_completions.push_back(e);
        rctx[e].kind = R_FREE;
      end
      LRSP_WB_PULL: begin
        if (rctx[e].kind != R_WB_SENT) fail($sformatf("WB_PULL for tag %0d not writing back", e));
        else if (m.src_tag.space != TAG_IN) fail("WB_PULL without an inbound entry");
        else if (rctx[e].stale) begin
          link_msg_t c = '0;
          c.socket = REMOTE;
          c.vc = VC_RSP;
          c.op = OP_W'(LRSP_WB_CANCEL);
          c.addr = rctx[e].addr;
          c.src_tag = '{space: TAG_OUT, index: ENTRY_W'(e)};
          c.dst_tag = m.src_tag;
          q_it_rsp.push_back(c);
        end else begin
          r_send_data(m.src_tag, DMETA_WB_DATA, rctx[e].value, rctx[e].addr, 0);
          rctx[e].kind = R_WB_DATA_SENT;
        end
      end
      LRSP_WB_COMP: begin
        if (rctx[e].kind != R_WB_SENT && rctx[e].kind != R_WB_DATA_SENT)
          fail($sformatf("WB_COMP for tag %0d not writing back", e));
        rctx[e].wb_comp = 1;
        r_completions.push_back(e);
        rctx[e].kind = R_FREE;
      end
      default: fail($sformatf("unexpected link response op %0d", m.op));
    endcase
  endtask

  task automatic r_take_dat(link_dat_t d);
    int e = int'(d.tag.index);
    if (d.tag.space != TAG_OUT) begin
      remote_snoop_reply_data.push_back(d);
      return;
    end
    if (rctx[e].kind != R_READ) begin
      fail($sformatf("data for tag %0d with no read", e));
      return;
    end
    if (d.beat != 1'(rctx[e].beats)) fail("data beats out of order");
    if (grant_e'(d.meta) != GRANT_ERR && beat_value(d.data) != ref_of(rctx[e].addr))
      fail($sformatf("read of line %h returned %h, expected %h", rctx[e].addr,
                     beat_value(d.data), ref_of(rctx[e].addr)));
    if (grant_e'(d.meta) != GRANT_ERR && d.data != make_beat(ref_of(rctx[e].addr), rctx[e].addr, d.beat))
      fail("data beat corrupted");
    rctx[e].beats++;
    rctx[e].grant = grant_e'(d.meta);
    if (rctx[e].beats == 2) begin
      line_addr_t a = rctx[e].addr;
      link_msg_t c = '0;
      unique case (rctx[e].grant)
        GRANT_M: begin
          // the new owner writes the line at once
          rstate[a] = ST_M;
          rvalue[a] = {$urandom(), $urandom()};
          ref_value[a] = rvalue[a];
        end
        GRANT_E: begin
          rstate[a] = ST_E;
          rvalue[a] = ref_of(a);
        end
        GRANT_S: begin
          if (rst_of(a) != ST_O) rstate[a] = ST_S;
          rvalue[a] = ref_of(a);
        end
        default: ;
      endcase
      c.socket = REMOTE;
      c.vc = VC_RSP;
      c.op = OP_W'(LRSP_COMP_ACK);
      c.addr = a;
      c.src_tag = '{space: TAG_OUT, index: ENTRY_W'(e)};
      r_ack_q.push_back('{due: cycle + r_ack_delay, msg: c});
      r_completions.push_back(e);
      rctx[e].kind = R_FREE;
    end
  endtask

  // ---------------------------------------------------------------------------
  // OUTBOUND TRACKER SEARCH MODEL
  // ---------------------------------------------------------------------------
  search_state_e ot_answer[line_addr_t];  // scripted answers, SRCH_NONE otherwise
  int ot_busy_count[line_addr_t];  // SRCH_BUSY this many times, then ot_answer
  int ot_none_count[line_addr_t];  // SRCH_NONE this many times first (writeback still queued)
  int ot_line_searches[line_addr_t];
  int ot_searches = 0;

  // Data taken by a first search is held until the snoop releases it. Every
  // hand-over of taken data must follow the combined response of the line's
  // broadcast, which the fabric model records when the entry takes it.
  tag_t ot_held[line_addr_t];  // snoop whose first search holds the line's data
  longint unsigned ot_held_cycle[line_addr_t];
  search_hand_e ot_hand[line_addr_t];  // last hand-over of the line's data
  logic [1:0] ot_hand_meta[line_addr_t];

  task automatic ot_hand_over(line_addr_t a, search_hand_e hand, logic [1:0] meta);
    if (!snoop_answered.exists(a) || (ot_held.exists(a) && snoop_answered[a] <= ot_held_cycle[a]))
      fail($sformatf("writeback data of line %h handed over before the combined response", a));
    ot_hand[a] = hand;
    ot_hand_meta[a] = meta;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ot_search.rsp_valid <= 1'b0;
    end else begin
      ot_search.rsp_valid <= ot_search.req_valid;
      ot_search.rsp_hit <= 1'b0;
      ot_search.rsp_state <= SRCH_NONE;
      ot_search.rsp_tag <= '0;
      ot_search.rsp_index <= '0;
      if (ot_search.req_valid) begin
        automatic line_addr_t a = ot_search.req_addr;
        automatic search_hand_e hand = ot_search.req_hand;
        ot_searches++;
        ot_line_searches[a] = ot_line_searches.exists(a) ? ot_line_searches[a] + 1 : 1;
        if (!ot_search.req_take) fail("remote snoop search without take");
        if (hand == HAND_SEND || hand == HAND_DROP) begin
          // the held writeback is stale and answers as no context
          if (!ot_held.exists(a)) fail($sformatf("release of line %h without held data", a));
          else if (ot_held[a] != ot_search.req_tag) fail("release by another snoop");
          else begin
            ot_hand_over(a, hand, ot_search.req_meta);
            ot_held.delete(a);
          end
        end else if (ot_none_count.exists(a) && ot_none_count[a] > 0) begin
          ot_none_count[a]--;
        end else if (ot_busy_count.exists(a) && ot_busy_count[a] > 0) begin
          ot_busy_count[a]--;
          ot_search.rsp_hit <= 1'b1;
          ot_search.rsp_state <= SRCH_BUSY;
        end else if (ot_answer.exists(a)) begin
          ot_search.rsp_hit <= ot_answer[a] != SRCH_NONE;
          ot_search.rsp_state <= ot_answer[a];
          if (ot_answer[a] == SRCH_DATA && hand == HAND_HOLD) begin
            if (ot_held.exists(a)) fail($sformatf("line %h held twice", a));
            ot_held[a] = ot_search.req_tag;
            ot_held_cycle[a] = cycle;
          end else if (ot_answer[a] == SRCH_DATA) begin
            ot_hand_over(a, hand, ot_search.req_meta);
          end
        end
      end
    end
  end
  assign ot_search.release_valid = 1'b0;
  assign ot_search.release_tag = '0;

  // ---------------------------------------------------------------------------
  // HOME AGENT AND LOCAL CACHES
  // ---------------------------------------------------------------------------
  // One transaction per line at a time, in arrival order per line.
  typedef enum int {
    H_PROXY_READ,
    H_WRITEBACK,
    H_LOCAL_READ
  } hkind_e;

  typedef enum int {
    HS_QUEUED,
    HS_LOCKED,  // line locked for a proxy read, snoop held by a test
    HS_SNOOP_WAIT,
    HS_DATA_SENT,
    HS_GO_SENT,
    HS_DONE
  } hstep_e;

  typedef struct {
    hkind_e kind;
    hstep_e step;
    line_addr_t addr;
    tag_t txn;
    bit own;
    bit to_export;  // writeback of an eviction entry
    home_tag_t home_tag;
    int snoop_beats;
    bit snoop_data;
    bit snoop_shared;
    bit snoop_poison;
    bit answered;
    int wb_beats;
    bit wb_cancel;
    longint unsigned snoop_value;
  } htxn_t;

  htxn_t htxn[$];
  bit line_busy[line_addr_t];
  moesi_e local_state[line_addr_t];  // local caches of the home socket
  longint unsigned local_value[line_addr_t];
  int home_tag_next = 0;
  int home_wb_data = 0;
  int home_wb_cancel = 0;
  int home_compacks = 0;
  int home_snoop_data = 0;
  bit home_hold_go = 0;
  bit home_snoop_hold = 0;
  line_addr_t home_snoop_hold_line;
  int proxy_reads = 0;
  htxn_t local_results[$];

  // next home tag that no open transaction uses
  function automatic home_tag_t new_home_tag();
    bit used;
    do begin
      used = 0;
      home_tag_next = (home_tag_next + 1) % 256;
      for (int i = 0; i < htxn.size(); i++)
      if (htxn[i].step != HS_DONE && htxn[i].home_tag == home_tag_t'(home_tag_next)) used = 1;
    end while (used);
    return home_tag_t'(home_tag_next);
  endfunction

  function automatic int htxn_by_tag(home_tag_t t);
    int found = -1;
    for (int i = 0; i < htxn.size(); i++)
    if (found < 0 && htxn[i].home_tag == t && htxn[i].step != HS_DONE) found = i;
    return found;
  endfunction

  function automatic int htxn_wb(line_addr_t a);
    int found = -1;
    for (int i = 0; i < htxn.size(); i++)
    if (found < 0 && htxn[i].kind == H_WRITEBACK && htxn[i].addr == a && htxn[i].step == HS_GO_SENT)
      found = i;
    return found;
  endfunction

  task automatic home_local_request(line_addr_t a, bit own, bit front = 0);
    htxn_t t;
    t = '{kind: H_LOCAL_READ, step: HS_QUEUED, addr: a, txn: '0, own: own, to_export: 0,
          home_tag: new_home_tag(), snoop_beats: 0, snoop_data: 0,
          snoop_shared: 0, snoop_poison: 0, answered: 0, wb_beats: 0, wb_cancel: 0,
          snoop_value: 0};
    if (front) htxn.push_front(t);
    else htxn.push_back(t);
  endtask

  task automatic home_accept_req(fab_req_t r, bit from_export);
    htxn_t t;
    t = '{kind: (r.op == FREQ_WB) ? H_WRITEBACK : H_PROXY_READ, step: HS_QUEUED, addr: r.addr,
          txn: r.txn, own: r.op == FREQ_RD_OWN, to_export: from_export,
          home_tag: new_home_tag(), snoop_beats: 0, snoop_data: 0,
          snoop_shared: 0, snoop_poison: 0, answered: 0, wb_beats: 0, wb_cancel: 0,
          snoop_value: 0};
    if (r.src != NODE_BRIDGE) fail("fabric request from the bridge with a wrong source node");
    if (r.op != FREQ_WB && !r.self_snoop) fail("proxy read without self_snoop");
    if (r.op == FREQ_WB && r.self_snoop) fail("writeback with self_snoop");
    if (r.op == FREQ_WB && r.txn.space != (from_export ? TAG_EVICT : TAG_IN))
      fail("writeback with a wrong context tag");
    if (r.op != FREQ_WB) proxy_reads++;
    htxn.push_back(t);
  endtask

  // the bridge's answer to a snoop of the home agent
  // A foreign snoop writes the filter before it answers, so no foreign snoop
  // pin of the line may still be held when the answer arrives.
  task automatic check_foreign_written(int i);
    line_addr_t a = htxn[i].addr;
    if (htxn[i].kind != H_LOCAL_READ) return;
`ifdef SFX_TB_RTL_FILTER
    // pins live inside the RTL filter, the test checks the order by its outcome
    return;
`endif
    for (int x = PIN_XSNP_BASE; x < PIN_XSNP_BASE + XSNP_ENTRIES; x++)
    if (pin_valid[x] && pin_set[x] == int'(a[FILTER_SET_W-1:0]) &&
        pin_tag[x] == a[LINE_W-1:FILTER_SET_W])
      fail($sformatf("foreign snoop of line %h answered before its filter write", a));
  endtask

  task automatic home_snoop_answer(fab_rsp_t r);
    int i = htxn_by_tag(r.tag);
    if (i < 0 || htxn[i].step != HS_SNOOP_WAIT || htxn[i].answered) begin
      fail($sformatf("snoop answer with home tag %0d matches no snoop", r.tag));
      return;
    end
    check_foreign_written(i);
    if (r.dst != HOME_NODE) fail("snoop answer to a wrong node");
    htxn[i].answered = 1;
    htxn[i].snoop_shared = r.op == FRSP_SNP_S;
    htxn[i].snoop_poison = r.op == FRSP_SNP_POISON;
  endtask

  task automatic home_take_dat(fab_dat_t d, bit from_export);
    if (d.home_tag != '0) fail($sformatf("%s to the home with home_tag %h, expected zero", d.op.name(), d.home_tag));
    if (d.op == FDAT_SNP_DATA) begin
      int i = htxn_by_tag(d.tag);
      if (i < 0 || htxn[i].step != HS_SNOOP_WAIT) begin
        fail($sformatf("snoop data with home tag %0d matches no snoop", d.tag));
        return;
      end
      if (d.beat != 1'(htxn[i].snoop_beats)) fail("snoop data beats out of order");
      if (!d.beat) check_foreign_written(i);
      if (d.data != make_beat(beat_value(d.data), d.addr, d.beat)) fail("snoop data corrupted");
      htxn[i].snoop_beats++;
      htxn[i].snoop_value = beat_value(d.data);
      htxn[i].snoop_shared = d.state == 2'(SNPST_S);
      if (htxn[i].snoop_beats == 2) begin
        htxn[i].snoop_data = 1;
        htxn[i].answered = 1;
        home_snoop_data++;
        home_mem[htxn[i].addr] = htxn[i].snoop_value;
      end
    end else begin
      int i = htxn_wb(d.addr);
      if (i < 0) begin
        fail($sformatf("writeback data for line %h with no writeback", d.addr));
        return;
      end
      if (htxn[i].to_export != from_export) fail("writeback data from a wrong unit");
      if (d.op == FDAT_WB_CANCEL) begin
        htxn[i].wb_cancel = 1;
        home_wb_cancel++;
        htxn[i].step = HS_DONE;
        line_busy[d.addr] = 0;
      end else begin
        if (d.beat != 1'(htxn[i].wb_beats)) fail("writeback beats out of order");
        if (d.data != make_beat(beat_value(d.data), d.addr, d.beat)) fail("writeback data corrupted");
        htxn[i].wb_beats++;
        if (htxn[i].wb_beats == 2) begin
          home_mem[d.addr] = beat_value(d.data);
          home_wb_data++;
          htxn[i].step = HS_DONE;
          line_busy[d.addr] = 0;
        end
      end
    end
  endtask

  task automatic home_step();
    foreach (htxn[i]) begin
      line_addr_t a = htxn[i].addr;
      unique case (htxn[i].step)
        HS_QUEUED: begin
          bit older = 0;
          for (int j = 0; j < i; j++) if (htxn[j].addr == a && htxn[j].step != HS_DONE) older = 1;
          if (htxn[i].kind == H_PROXY_READ && home_snoop_hold && a == home_snoop_hold_line &&
              !older && !(line_busy.exists(a) && line_busy[a])) begin
            // the line is locked, the snoop of the bridge waits for the knob
            line_busy[a] = 1;
            htxn[i].step = HS_LOCKED;
          end else if (!older && !(line_busy.exists(a) && line_busy[a])) begin
            line_busy[a] = 1;
            if (htxn[i].kind == H_WRITEBACK) begin
              if (!home_hold_go) begin
                fab_rsp_t g = '0;
                g.op = FRSP_WB_GO;
                g.dst = NODE_BRIDGE;
                g.src = HOME_NODE;
                g.tag = HOME_TAG_W'(htxn[i].txn);
                g.addr = a;
                if (htxn[i].to_export) q_fp_xs_rsp.push_back(g);
                else q_fp_it_rsp.push_back(g);
                htxn[i].step = HS_GO_SENT;
              end else line_busy[a] = 0;
            end else begin
              fab_snp_t s = '0;
              // local caches give up the line for an exclusive request
              if (htxn[i].own && local_state.exists(a) && local_state[a] == ST_M) begin
                home_mem[a] = local_value[a];
              end
              if (htxn[i].own) local_state[a] = ST_I;
              s.op = htxn[i].own ? FSNP_INV : FSNP_SHARED;
              s.addr = a;
              s.self_snoop = htxn[i].kind == H_PROXY_READ;
              s.req_node = (htxn[i].kind == H_PROXY_READ) ? NODE_BRIDGE : 5'd0;
              s.req_txn = htxn[i].txn;
              s.home_node = HOME_NODE;
              s.home_tag = htxn[i].home_tag;
              q_fp_xs_snp.push_back(s);
              htxn[i].step = HS_SNOOP_WAIT;
            end
          end
        end
        HS_LOCKED: begin
          if (!home_snoop_hold) begin
            fab_snp_t s = '0;
            if (htxn[i].own) local_state[a] = ST_I;
            s.op = htxn[i].own ? FSNP_INV : FSNP_SHARED;
            s.addr = a;
            s.self_snoop = 1'b1;
            s.req_node = NODE_BRIDGE;
            s.req_txn = htxn[i].txn;
            s.home_node = HOME_NODE;
            s.home_tag = htxn[i].home_tag;
            q_fp_xs_snp.push_back(s);
            htxn[i].step = HS_SNOOP_WAIT;
          end
        end
        HS_SNOOP_WAIT: begin
          if (htxn[i].answered) begin
            if (htxn[i].kind == H_LOCAL_READ) begin
              local_results.push_back(htxn[i]);
              htxn[i].step = HS_DONE;
              line_busy[a] = 0;
            end else begin
              grant_e g;
              if (htxn[i].own) g = GRANT_M;
              else if (htxn[i].snoop_shared || (local_state.exists(a) && local_state[a] != ST_I))
                g = GRANT_S;
              else g = GRANT_E;
              for (int b = 0; b < 2; b++) begin
                fab_dat_t d = '0;
                d.op = FDAT_DATA;
                d.dst = NODE_BRIDGE;
                d.src = HOME_NODE;
                d.tag = HOME_TAG_W'(htxn[i].txn);
                d.home_tag = htxn[i].home_tag;
                d.state = 2'(g);
                d.beat = 1'(b);
                d.addr = a;
                d.data = make_beat(mem_of(a), a, 1'(b));
                q_fp_it_dat.push_back(d);
              end
              htxn[i].step = HS_DATA_SENT;
            end
          end
        end
        default: ;
      endcase
    end
    while (htxn.size() > 0 && htxn[0].step == HS_DONE) void'(htxn.pop_front());
  endtask

  // local caching agents answer the inbound tracker's snoop broadcasts
  typedef struct {
    longint due;
    fab_snp_t snp;
  } timed_snp_t;
  timed_snp_t local_snoop_q[$];
  int local_snoops = 0;

  task automatic local_answer(fab_snp_t s);
    moesi_e st = local_state.exists(s.addr) ? local_state[s.addr] : ST_I;
    if (s.self_snoop || s.req_node != NODE_BRIDGE || s.home_node != NODE_BRIDGE ||
        s.home_tag[7:6] != 2'(TAG_SNP))
      fail("bridge snoop broadcast with wrong fields");
    if (st == ST_M || st == ST_O) begin
      for (int b = 0; b < 2; b++) begin
        fab_dat_t d = '0;
        d.op = FDAT_SNP_DATA;
        d.dst = NODE_BRIDGE;
        d.src = 5'd0;
        d.tag = s.home_tag;
        d.state = (s.op == FSNP_INV) ? 2'(SNPST_I) : 2'(SNPST_S);
        d.beat = 1'(b);
        d.addr = s.addr;
        d.data = make_beat(local_value[s.addr], s.addr, 1'(b));
        q_fp_it_dat.push_back(d);
      end
    end else begin
      fab_rsp_t r = '0;
      r.op = (st == ST_I || s.op == FSNP_INV) ? FRSP_SNP_I : FRSP_SNP_S;
      r.dst = NODE_BRIDGE;
      r.src = 5'd0;
      r.tag = s.home_tag;
      r.addr = s.addr;
      q_fp_it_rsp.push_back(r);
    end
    if (s.op == FSNP_INV) local_state[s.addr] = ST_I;
    else if (st != ST_I) local_state[s.addr] = ST_S;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (it_fp_req.valid && it_fp_req.ready) home_accept_req(it_fp_req.data, 0);
      if (xs_fp_req.valid && xs_fp_req.ready) home_accept_req(xs_fp_req.data, 1);
      if (xs_fp_rsp.valid && xs_fp_rsp.ready) home_snoop_answer(xs_fp_rsp.data);
      if (it_fp_rsp.valid && it_fp_rsp.ready) begin
        automatic fab_rsp_t r = it_fp_rsp.data;
        automatic int i = htxn_by_tag(r.tag);
        if (r.op != FRSP_COMP_ACK) fail("inbound tracker sent a response other than CompAck");
        else if (i < 0 || htxn[i].step != HS_DATA_SENT) fail($sformatf("CompAck tag %0d matches no grant (i %0d n %0d first %p)", r.tag, i, htxn.size(), htxn[0]));
        else begin
          home_compacks++;
          htxn[i].step = HS_DONE;
          line_busy[htxn[i].addr] = 0;
        end
      end
      if (it_fp_dat.valid && it_fp_dat.ready) home_take_dat(it_fp_dat.data, 0);
      if (xs_fp_dat.valid && xs_fp_dat.ready) home_take_dat(xs_fp_dat.data, 1);
      if (it_fp_snp.valid && it_fp_snp.ready) begin
        local_snoops++;
        local_snoop_q.push_back('{due: cycle + 3, snp: it_fp_snp.data});
      end
      if (local_snoop_q.size() > 0 && local_snoop_q[0].due <= cycle) begin
        local_answer(local_snoop_q[0].snp);
        void'(local_snoop_q.pop_front());
      end
      home_step();
    end
  end

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  int err_not_home = 0;
  int err_other = 0;
  int bypass_req_same = 0;
  int bypass_req_before = 0;
  int bypass_ack_same = 0;
  int bypass_ack_before = 0;
  int victims = 0;
  int bypass_move_same = 0;
  int victims_of_unpinned = 0;  // victim matches a snoop context before its lookup
  int bypass_move_before = 0;
  longint rsnp_born[64];
  int rsnp_worst_wait = 0;
  int group_enabled_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (err_it[e]) begin
        if (err_it[e].valid) begin
          if (err_it[e].code == ERR_NOT_HOME) err_not_home++;
          else begin
            err_other++;
            fail($sformatf("inbound tracker reported error %s", err_it[e].code.name()));
          end
        end
      end
      foreach (err_xs[e]) begin
        if (err_xs[e].valid) begin
          err_other++;
          fail($sformatf("export snoop engine reported error %s (rsp %b dat %b sdata %b frsp %b snp %b)", err_xs[e].code.name(), ls_xs_rsp.valid, ls_xs_dat.valid, it_xs_data.valid, fp_xs_rsp.valid, fp_xs_snp.valid));
        end
      end
      // retirements that the allocation stage must see beside its CAM result
      if (u_in_tracker.u_alloc.s2_valid_q) begin
        if (|(u_in_tracker.u_alloc.s2_tail_req_q & u_in_tracker.u_alloc.retire_req_vec)) bypass_req_same++;
        if (|(u_in_tracker.u_alloc.s2_tail_ack_q & u_in_tracker.u_alloc.retire_ack_vec)) bypass_ack_same++;
      end
      if (u_in_tracker.u_alloc.s1_valid_q) begin
        if (|(u_in_tracker.u_alloc.s1_tail_req & u_in_tracker.u_alloc.retire_req_vec)) bypass_req_before++;
        if (|(u_in_tracker.u_alloc.s1_tail_ack & u_in_tracker.u_alloc.retire_ack_vec)) bypass_ack_before++;
      end
      if (u_in_tracker.u_alloc.s2_valid_q &&
          |(u_in_tracker.u_alloc.s2_tail_req_q & u_in_tracker.u_alloc.move_req_vec))
        bypass_move_same++;
      if (u_in_tracker.u_alloc.s1_valid_q &&
          |(u_in_tracker.u_alloc.s1_tail_req & u_in_tracker.u_alloc.move_req_vec))
        bypass_move_before++;
      // remote snoop latency, link acceptance to reply, by the snoop's tag
      if (ls_it_snp.valid && ls_it_snp.ready) rsnp_born[ls_it_snp.data.src_tag.index] = cycle;
      if (it_ls_rsp.valid && it_ls_rsp.ready && it_ls_rsp.data.src_tag.space == TAG_SNP &&
          cycle - rsnp_born[it_ls_rsp.data.dst_tag.index] > rsnp_worst_wait)
        rsnp_worst_wait = int'(cycle - rsnp_born[it_ls_rsp.data.dst_tag.index]);
      group_enabled_cycles += $countones(group_req);
      // a victim never matches a line held by an inbound, CompAck or snoop context
      if (filter_xs.rsp_valid && filter_xs.rsp_victim_valid) begin
        victims++;
        for (int i = 0; i < IN_ENTRIES; i++)
        if (u_in_tracker.entry_q[i].state != 0 && u_in_tracker.entry_q[i].addr == filter_xs.rsp_victim_addr &&
            u_in_tracker.entry_q[i].pinned)
          fail("eviction victim is pinned by an inbound entry");
        for (int k = 0; k < ACK_ENTRIES; k++)
        if (u_in_tracker.u_ack_table.entry_q[k].state != 0 &&
            u_in_tracker.u_ack_table.entry_q[k].addr == filter_xs.rsp_victim_addr &&
            u_in_tracker.u_ack_table.entry_q[k].pinned)
          fail("eviction victim is pinned by a CompAck table entry");
        for (int c = 0; c < IN_ENTRIES + XSNP_ENTRIES; c++)
        if (u_export_snoop.ctx_busy[c] && !u_export_snoop.ctx_pinned[c] &&
            u_export_snoop.ctx_addr[c] == filter_xs.rsp_victim_addr)
          victims_of_unpinned++;
      end
    end
  end

  // Every DUT output holds valid and data while ready is low. A reply to a
  // socket whose link went down may be withdrawn, so the check pauses while a
  // link is unusable or the bridge is isolated.
  int stall_checks = 0;

`define TB_STABLE(ifc, T) \
  always @(posedge clk) begin : g_stable_``ifc \
    logic was_stalled; \
    T held; \
    if (!rst_n || !link_usable[0] || cfg.isolated) was_stalled = 1'b0; \
    else begin \
      if (was_stalled) begin \
        stall_checks++; \
        if (!ifc.valid || ifc.data !== held) \
          fail($sformatf("output %s changed while stalled", `"ifc`")); \
      end \
      was_stalled = ifc.valid && !ifc.ready; \
      held = ifc.data; \
    end \
  end

  `TB_STABLE(it_ls_rsp, link_msg_t)
  `TB_STABLE(it_ls_dat, link_dat_t)
  `TB_STABLE(it_fp_req, fab_req_t)
  `TB_STABLE(it_fp_snp, fab_snp_t)
  `TB_STABLE(it_fp_rsp, fab_rsp_t)
  `TB_STABLE(it_fp_dat, fab_dat_t)
  `TB_STABLE(xs_fp_req, fab_req_t)
  `TB_STABLE(xs_fp_rsp, fab_rsp_t)
  `TB_STABLE(xs_fp_dat, fab_dat_t)
  `TB_STABLE(xs_ls_snp, link_msg_t)
  `undef TB_STABLE

  // filter requests hold while the filter does not take them
`define TB_FILTER_STABLE(ifc) \
  always @(posedge clk) begin : g_filter_stable_``ifc \
    logic was_stalled; \
    logic [$bits(filter_entry_t)+PIN_W+FILTER_WAY_W+LINE_W+1:0] held; \
    logic [$bits(filter_entry_t)+PIN_W+FILTER_WAY_W+LINE_W+1:0] now; \
    logic move_was_stalled; \
    logic [2*PIN_W+LINE_W-1:0] move_held; \
    logic [2*PIN_W+LINE_W-1:0] move_now; \
    now = {ifc.req_op, ifc.req_addr, ifc.req_way, ifc.req_entry, ifc.req_pin}; \
    move_now = {ifc.move_addr, ifc.move_pin, ifc.move_pin_to}; \
    if (!rst_n) begin \
      was_stalled = 1'b0; \
      move_was_stalled = 1'b0; \
    end else begin \
      if (was_stalled) begin \
        stall_checks++; \
        if (!ifc.req_valid || now !== held) \
          fail($sformatf("filter request on %s changed while stalled", `"ifc`")); \
      end \
      if (move_was_stalled) begin \
        stall_checks++; \
        if (!ifc.move_valid || move_now !== move_held) \
          fail($sformatf("filter move on %s changed while stalled", `"ifc`")); \
      end \
      was_stalled = ifc.req_valid && !ifc.req_ready; \
      held = now; \
      move_was_stalled = ifc.move_valid && !ifc.move_ready; \
      move_held = move_now; \
    end \
  end

  `TB_FILTER_STABLE(filter_it)
  `TB_FILTER_STABLE(filter_xs)
  `undef TB_FILTER_STABLE

  // handshake trace for debugging, +trace
  bit trace = 0;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (ls_it_req.valid && ls_it_req.ready) $display("[%0d] link req  %p", cycle, ls_it_req.data);
      if (it_fp_req.valid && it_fp_req.ready) $display("[%0d] it fab req %p", cycle, it_fp_req.data);
      if (xs_fp_req.valid && xs_fp_req.ready) $display("[%0d] xs fab req %p", cycle, xs_fp_req.data);
      if (fp_xs_snp.valid && fp_xs_snp.ready) $display("[%0d] home snoop %p", cycle, fp_xs_snp.data);
      if (xs_fp_rsp.valid && xs_fp_rsp.ready) $display("[%0d] xs fab rsp %p", cycle, xs_fp_rsp.data);
      if (it_fp_rsp.valid && it_fp_rsp.ready) $display("[%0d] it fab rsp %p", cycle, it_fp_rsp.data);
      if (fp_it_rsp.valid && fp_it_rsp.ready) $display("[%0d] fab rsp to it %p", cycle, fp_it_rsp.data);
      if (fp_xs_rsp.valid && fp_xs_rsp.ready) $display("[%0d] fab rsp to xs %p", cycle, fp_xs_rsp.data);
      if (fp_it_dat.valid && fp_it_dat.ready) $display("[%0d] fab dat to it op %0d tag %h beat %0d", cycle, fp_it_dat.data.op, fp_it_dat.data.tag, fp_it_dat.data.beat);
      if (it_fp_dat.valid && it_fp_dat.ready) $display("[%0d] it fab dat op %0d tag %h beat %0d", cycle, it_fp_dat.data.op, it_fp_dat.data.tag, it_fp_dat.data.beat);
      if (xs_fp_dat.valid && xs_fp_dat.ready) $display("[%0d] xs fab dat op %0d tag %h beat %0d", cycle, xs_fp_dat.data.op, xs_fp_dat.data.tag, xs_fp_dat.data.beat);
      if (xs_ls_snp.valid && xs_ls_snp.ready) $display("[%0d] link snoop %p", cycle, xs_ls_snp.data);
      if (it_ls_rsp.valid && it_ls_rsp.ready) $display("[%0d] it link rsp %p", cycle, it_ls_rsp.data);
      if (it_ls_dat.valid && it_ls_dat.ready) $display("[%0d] it link dat tag %h beat %0d meta %0d", cycle, it_ls_dat.data.tag, it_ls_dat.data.beat, it_ls_dat.data.meta);
      if (ls_it_rsp.valid) $display("[%0d] link rsp to it %p", cycle, ls_it_rsp.data);
      if (ls_xs_rsp.valid) $display("[%0d] link rsp to xs %p", cycle, ls_xs_rsp.data);
      if (ls_it_dat.valid) $display("[%0d] link dat to it tag %h beat %0d meta %0d", cycle, ls_it_dat.data.tag, ls_it_dat.data.beat, ls_it_dat.data.meta);
      if (ls_xs_dat.valid) $display("[%0d] link dat to xs tag %h beat %0d meta %0d", cycle, ls_xs_dat.data.tag, ls_xs_dat.data.beat, ls_xs_dat.data.meta);
      if (xs_it_done.valid && xs_it_done.ready) $display("[%0d] self-snoop done %p", cycle, xs_it_done.data);
      if (it_xs_data.valid && it_xs_data.ready) $display("[%0d] self-snoop data %p", cycle, it_xs_data.data);
      if (filter_it.req_valid && !filter_it.req_ready) $display("[%0d] it filter waits %s pin %0d way %0d entry %p", cycle, filter_it.req_op.name(), filter_it.req_pin, filter_it.req_way, filter_it.req_entry);
      if (filter_it.move_valid && !filter_it.move_ready) $display("[%0d] it filter move waits pin %0d to %0d", cycle, filter_it.move_pin, filter_it.move_pin_to);
      if (filter_it.move_valid && filter_it.move_ready) $display("[%0d] it filter move pin %0d to %0d", cycle, filter_it.move_pin, filter_it.move_pin_to);
      if (filter_it.req_valid && filter_it.req_ready) $display("[%0d] it filter %s pin %0d way %0d entry %p", cycle, filter_it.req_op.name(), filter_it.req_pin, filter_it.req_way, filter_it.req_entry);
      if (filter_xs.req_valid && filter_xs.req_ready) $display("[%0d] xs filter %s pin %0d way %0d entry %p", cycle, filter_xs.req_op.name(), filter_xs.req_pin, filter_xs.req_way, filter_xs.req_entry);
      if (filter_it.rsp_valid) $display("[%0d] it filter rsp %p", cycle, pipe_it[2]);
      if (filter_xs.rsp_valid) $display("[%0d] xs filter rsp %p", cycle, pipe_xs[2]);
      if (xs_search.req_valid) $display("[%0d] xs search %h", cycle, xs_search.req_addr);
      if (xs_search.rsp_valid) $display("[%0d] xs search rsp hit %0d tag %h", cycle, xs_search.rsp_hit, xs_search.rsp_tag);
      if (xs_search.release_valid) $display("[%0d] xs release %h", cycle, xs_search.release_tag);
      if (u_in_tracker.entry_q[0].state != 0) $display("[%0d] entry0 %s pinned %0d", cycle, u_in_tracker.entry_q[0].state.name(), u_in_tracker.entry_q[0].pinned);
    end
  end

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // A remote snoop that backs off from a busy writeback shows no traffic
  // between its searches, so quiet also needs every snoop credit back.
  task automatic wait_idle(int limit = 20000);
    int quiet = 0;
    for (int c = 0; c < limit; c++) begin
      @(posedge clk);
      if (q_it_req.size() == 0 && q_it_rsp.size() == 0 && q_it_dat.size() == 0 &&
          q_xs_rsp.size() == 0 && q_xs_dat.size() == 0 && q_fp_it_rsp.size() == 0 &&
          q_fp_it_dat.size() == 0 && q_fp_xs_snp.size() == 0 && q_fp_xs_rsp.size() == 0 &&
          r_snoop_q.size() == 0 && r_ack_q.size() == 0 && local_snoop_q.size() == 0 &&
          htxn.size() == 0 && !r_busy() && snp_credits == link_snp_credits(SOCKETS))
        quiet++;
      else quiet = 0;
      if (quiet > 40) return;
    end
    $fatal(1, "watchdog: no quiescence within %0d cycles", limit);
  endtask

  function automatic bit r_busy();
    for (int e = 0; e < 64; e++) if (rctx[e].kind != R_FREE) return 1;
    return 0;
  endfunction

  // a remote-homed line would be homed elsewhere, so tests use lines below it
  function automatic line_addr_t line_at(int set, int tag);
    return {FILTER_TAG_W'(tag), FILTER_SET_W'(set)};
  endfunction

  task automatic expect_filter(line_addr_t a, bit present, bit owner);
    bit found;
    filter_entry_t e = filter_lookup_line(a, found);
    if (present != (found && e.presence[0]))
      fail($sformatf("filter presence of line %h is %0d, expected %0d", a, found && e.presence[0],
                     present));
    if (present && owner != (e.owner_valid && e.owner == 0))
      fail($sformatf("filter owner of line %h is %0d, expected %0d", a, e.owner_valid, owner));
  endtask

  task automatic check_final();
    // credits back, filter consistent with the remote socket, memory current
    if (req_credits != link_req_credits(SOCKETS))
      fail($sformatf("REQ credits %0d of %0d returned", req_credits, link_req_credits(SOCKETS)));
    if (snp_credits != link_snp_credits(SOCKETS))
      fail($sformatf("SNP credits %0d of %0d returned", snp_credits, link_snp_credits(SOCKETS)));
    foreach (ot_held[a]) fail($sformatf("held writeback data of line %h never released", a));
    if (xs_answer_owed != '0) fail("answer owed flag set at the end");
    $display("STATS answer owed checked in %0d cycles", owed_checked);
    if (r_snoop_delay > 4 && owed_checked == 0)
      fail("no snoop held long enough to check the answer owed flag");
`ifdef SFX_TB_RTL_FILTER
    // the pins of the RTL filter are checked by its own bound checker
`else
    foreach (pin_valid[s]) if (pin_valid[s]) fail($sformatf("filter pin %0d still held", s));
`endif
    foreach (rstate[a]) begin
      bit found;
      filter_entry_t e = filter_lookup_line(a, found);
      if (rstate[a] != ST_I && !(found && e.presence[0]))
        fail($sformatf("remote holds line %h in %s but the filter has no presence", a, rstate[a].name()));
      if ((rstate[a] == ST_E || rstate[a] == ST_M) && !(found && e.owner_valid))
        fail($sformatf("remote owns line %h but the filter records no owner", a));
      if (rstate[a] != ST_M && mem_of(a) != ref_of(a))
        fail($sformatf("memory of line %h is %h, expected %h", a, mem_of(a), ref_of(a)));
    end
  endtask

  task automatic preload_remote(line_addr_t a, moesi_e st, int way, bit nru = 1);
    filter_entry_t e = '0;
    int set = int'(a[FILTER_SET_W-1:0]);
`ifdef SFX_TB_RTL_FILTER
    $fatal(1, "preload needs the behavioral filter, test %s is not for the RTL filter", test_name);
`endif
    rstate[a] = st;
    if (st == ST_M) begin
      rvalue[a] = {$urandom(), $urandom()};
      ref_value[a] = rvalue[a];
    end else rvalue[a] = ref_of(a);
    e.tag = a[LINE_W-1:FILTER_SET_W];
    e.valid = st != ST_I;
    e.presence = 3'b001;
    e.owner_valid = st == ST_M || st == ST_E;
    e.owner = '0;
    e.nru = nru;
    farray[set*FILTER_WAYS+way] = e;
  endtask

  task automatic wait_for(ref int counter, input int target, input int limit = 5000);
    for (int c = 0; c < limit && counter < target; c++) @(posedge clk);
    if (counter < target) $fatal(1, "watchdog: counter stuck at %0d, waiting for %0d", counter, target);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic t_read_miss();
    int e;
    line_addr_t a = line_at(5, 1);
    r_read(a, 0, e);
    wait_idle();
    if (rctx[e].grant != GRANT_E) fail("read of an unshared line not granted E");
    if (snoops_seen != 0) fail("read miss sent a snoop over the link");
    if (home_compacks != 1) fail("home did not get exactly one CompAck");
    expect_filter(a, 1, 1);
  endtask

  task automatic t_read_hit_sharer();
    int e;
    line_addr_t a = line_at(6, 1);
    preload_remote(a, ST_S, 0);
    r_read(a, 0, e);
    wait_idle();
    if (rctx[e].grant != GRANT_S) fail("read of a shared line not granted S");
    if (snoops_seen != 0) fail("read of a line with sharers only snooped the link");
    expect_filter(a, 1, 0);
  endtask

  task automatic t_rdown_remote_owner();
    int e;
    line_addr_t a = line_at(7, 1);
    preload_remote(a, ST_M, 3);
    r_read(a, 1, e);
    wait_idle();
    if (snoops_seen != 1) fail("RdOwn with a remote owner did not snoop the owner once");
    if (home_snoop_data != 1) fail("snoop data was not forwarded to the home agent");
    if (rctx[e].grant != GRANT_M) fail("RdOwn not granted M");
    expect_filter(a, 1, 1);
  endtask

  task automatic t_compack_table();
    int e;
    line_addr_t a = line_at(8, 1);
    r_hold_acks = 1;
    r_read(a, 0, e);
    cycles(300);
    if (home_compacks != 0) fail("home CompAck sent before the requester's CompAck");
    expect_filter(a, 0, 0);
    if (req_credits != link_req_credits(SOCKETS)) fail("REQ credit not returned once the data left");
    r_hold_acks = 0;
    wait_idle();
    if (home_compacks != 1) fail("home CompAck missing");
    expect_filter(a, 1, 1);
  endtask

  task automatic t_wb_owner();
    int e;
    int w;
    line_addr_t a = line_at(9, 1);
    preload_remote(a, ST_M, 2);
    r_writeback(a, w);
    wait_idle();
    if (!rctx[w].wb_comp && r_completions.size() == 0) fail("writeback did not complete");
    if (home_wb_data != 1) fail("owner writeback did not reach the home agent");
    expect_filter(a, 0, 0);
    if (mem_of(a) != ref_of(a)) fail("writeback data not in memory");
  endtask

  task automatic t_wb_stale();
    int w;
    line_addr_t a = line_at(10, 1);
    preload_remote(a, ST_S, 1);
    rstate[a] = ST_O;  // a dirty copy the filter does not record as owner
    r_writeback(a, w);
    wait_idle();
    if (home_wb_data != 0 || home_wb_cancel != 0) fail("stale writeback reached the home agent");
    if (r_completions.size() != 1) fail("stale writeback did not complete");
    expect_filter(a, 1, 0);
  endtask

  task automatic t_wb_cancel();
    int w;
    line_addr_t a = line_at(11, 1);
    preload_remote(a, ST_M, 4);
    home_hold_go = 1;
    r_writeback(a, w);
    // the writeback is at the home agent; a local RdOwn goes first
    for (int c = 0; c < 2000 && htxn.size() == 0; c++) @(posedge clk);
    home_local_request(a, 1, 1);
    home_hold_go = 0;
    wait_idle();
    if (home_wb_cancel != 1) fail("crossed writeback did not cancel at the home agent");
    if (local_results.size() != 1 || !local_results[0].snoop_data)
      fail("local RdOwn did not get the data from the writeback buffer");
    expect_filter(a, 0, 0);
  endtask

  task automatic t_dr6();
    int e;
    int w;
    line_addr_t a = line_at(12, 1);
    preload_remote(a, ST_M, 0);
    r_read(a, 0, e);  // a second cache of the owner socket reads
    wait_idle();
    if (rctx[e].grant != GRANT_S) fail("read beside the owner not granted S");
    expect_filter(a, 1, 0);
    r_writeback(a, w);  // the former owner writes back its O copy
    wait_idle();
    if (home_wb_data != 0) fail("writeback of a socket no longer owner was not stale");
    expect_filter(a, 1, 0);
  endtask

  task automatic t_dr8();
    int w;
    line_addr_t a = line_at(13, 1);
    preload_remote(a, ST_M, 0);
    r_hold_snoops = 1;
    home_local_request(a, 1);
    wait_for(snoops_seen, 1);
    r_writeback(a, w);
    cycles(200);
    // parked at allocation: no owner check and nothing sent to the home agent
    if (home_wb_data + home_wb_cancel != 0 || it_filter_accepts != 0 || htxn.size() != 1)
      fail("writeback was not parked behind the export snoop");
    r_hold_snoops = 0;
    wait_idle();
    if (home_wb_data != 0) fail("writeback behind a snoop wrote memory");
    if (local_results.size() != 1 || !local_results[0].snoop_data)
      fail("snoop did not take the writeback data");
    expect_filter(a, 0, 0);
  endtask

  // fill a set so that a lookup of a new line evicts the way holding victim
  task automatic fill_set(int set, line_addr_t victim, moesi_e victim_state);
    for (int w = 0; w < FILTER_WAYS; w++) begin
      line_addr_t l = line_at(set, 100 + w);
      if (w == 6) preload_remote(victim, victim_state, w, 0);
      else preload_remote(l, ST_S, w, 1);
    end
  endtask

  task automatic t_evict_dirty();
    int e;
    line_addr_t v = line_at(14, 3);
    line_addr_t a = line_at(14, 4);
    fill_set(14, v, ST_M);
    r_read(a, 0, e);
    wait_idle();
    if (snoops_to_evict != 1) fail("eviction did not back-invalidate the victim");
    if (home_wb_data != 1) fail("dirty victim was not written back");
    if (rst_of(v) != ST_I) fail("victim still held by the remote socket");
    expect_filter(v, 0, 0);
    expect_filter(a, 1, 1);
  endtask

  task automatic t_evict_before_wb();
    int e;
    int w;
    line_addr_t v = line_at(15, 3);
    line_addr_t a = line_at(15, 4);
    fill_set(15, v, ST_M);
    filter_hold_it = 1;
    r_writeback(v, w);
    r_read(a, 0, e);
    wait_for(snoops_to_evict, 1);
    filter_hold_it = 0;
    wait_idle();
    if (home_wb_data != 1) fail("victim data not written back exactly once");
    if (!rctx[w].wb_comp) fail("writeback did not complete");
    if (mem_of(v) != ref_of(v)) fail("victim data lost");
    expect_filter(v, 0, 0);
  endtask

  task automatic t_snoop_under_evict();
    int e;
    line_addr_t v = line_at(16, 3);
    line_addr_t a = line_at(16, 4);
    fill_set(16, v, ST_M);
    r_hold_snoops = 1;
    r_read(a, 0, e);
    wait_for(snoops_to_evict, 1);
    home_local_request(v, 1);
    cycles(100);
    r_hold_snoops = 0;
    wait_idle();
    if (local_results.size() != 1 || !local_results[0].snoop_data)
      fail("home snoop of a line under eviction did not get the eviction data");
    if (home_wb_data != 0) fail("eviction wrote back data that a snoop took");
    if (mem_of(v) != ref_of(v)) fail("victim data lost");
  endtask

  task automatic t_foreign_miss();
    line_addr_t a = line_at(17, 1);
    home_local_request(a, 1);
    wait_idle();
    if (local_results.size() != 1 || local_results[0].snoop_data || local_results[0].snoop_shared)
      fail("foreign snoop miss not answered invalid");
    if (snoops_seen != 0) fail("foreign snoop miss went over the link");
  endtask

  task automatic t_foreign_hit();
    line_addr_t a = line_at(18, 1);
    line_addr_t b = line_at(18, 2);
    preload_remote(a, ST_S, 0);
    preload_remote(b, ST_E, 1);
    home_local_request(a, 1);
    home_local_request(b, 0);
    wait_idle();
    if (local_results.size() != 2) fail("foreign snoops not answered");
    else begin
      if (local_results[0].snoop_shared || local_results[0].snoop_data)
        fail("SnpInv of a sharer not answered invalid");
      if (!local_results[1].snoop_shared) fail("SnpShared of an E owner not answered shared");
    end
    expect_filter(a, 0, 0);
    expect_filter(b, 1, 0);
    if (rst_of(a) != ST_I || rst_of(b) != ST_S) fail("remote states after foreign snoops wrong");
  endtask

  task automatic t_same_line_order();
    int e[4];
    line_addr_t a = line_at(19, 1);
    for (int k = 0; k < 4; k++) r_read(a, k[0], e[k]);
    wait_idle();
    for (int k = 0; k < 4; k++)
    if (r_completions[k] != e[k]) fail($sformatf("completion %0d out of arrival order", k));
    if (proxy_reads != 4) fail("parked requests not issued one by one");
  endtask

  task automatic t_bypass(bit same_cycle);
    // A same-line request meets the retirement of the line owner at every
    // offset: a CompAck table entry after a read, a request entry after a
    // stale writeback.
    line_addr_t a = line_at(20, 1);
    r_ack_delay = 0;
    for (int offset = 0; offset < 24; offset++) begin
      int e;
      int f;
      r_read(a, 0, e);
      for (int c = 0; c < 2000 && rctx[e].kind != R_FREE; c++) @(posedge clk);
      cycles(offset);
      r_read(a, 0, f);
      wait_idle();
    end
    // the second read is sent while the stale writeback is still open
    for (int offset = 0; offset < 32; offset++) begin
      int e;
      int f;
      r_writeback(a, e);
      cycles(offset);
      r_read(a, 0, f);
      wait_idle();
    end
    $display("bypass events: req retire same cycle %0d, cycle before %0d; ack retire same cycle %0d, cycle before %0d",
             bypass_req_same, bypass_req_before, bypass_ack_same, bypass_ack_before);
    if (same_cycle && (bypass_req_same == 0 || bypass_ack_same == 0))
      fail("retire in the allocation cycle not reached for both owner kinds");
    if (!same_cycle && (bypass_req_before == 0 || bypass_ack_before == 0))
      fail("retire in the CAM cycle not reached for both owner kinds");
  endtask

  task automatic t_remote_snoop();
    line_addr_t a = REMOTE_HOMED + 5;
    line_addr_t b = REMOTE_HOMED + 6;
    line_addr_t c = REMOTE_HOMED + 7;
    link_msg_t s = '0;
    local_state[a] = ST_M;
    local_value[a] = 64'hDEAD_0000_0000_0001;
    ot_answer[b] = SRCH_DATA;
    ot_busy_count[c] = 2;
    s.socket = REMOTE;
    s.vc = VC_SNP;
    s.op = OP_W'(LSNP_INV);
    s.addr = a;
    s.src_tag = '{space: TAG_SNP, index: 6'd3};
    q_it_snp.push_back(s);
    s.addr = b;
    s.src_tag = '{space: TAG_SNP, index: 6'd4};
    q_it_snp.push_back(s);
    s.addr = c;
    s.src_tag = '{space: TAG_SNP, index: 6'd5};
    q_it_snp.push_back(s);
    wait_idle();
    if (remote_snoop_reply_data.size() != 2) fail("remote snoop of a dirty local line sent no data");
    else if (beat_value(remote_snoop_reply_data[0].data) != 64'hDEAD_0000_0000_0001)
      fail("remote snoop data wrong");
    if (remote_snoop_replies != 1) fail("expected exactly one response without data");
    if (remote_snoop_reply_msgs.size() > 0 && remote_snoop_reply_msgs[0].dst_tag.index != 5)
      fail("response of the busy search to a wrong snoop");
    if (ot_searches < 5) fail("busy writeback was not searched again");
  endtask

  task automatic t_snoop_before_ready();
    // the filter model is still in its sweep when this runs
    line_addr_t a = line_at(21, 1);
    home_local_request(a, 1);
    for (int c = 0; c < 200 && local_results.size() == 0; c++) @(posedge clk);
    if (filter_ready) fail("snoop was not answered before the filter became ready");
    if (local_results.size() != 1 || local_results[0].snoop_data || local_results[0].snoop_shared ||
        local_results[0].snoop_poison)
      fail("snoop before the filter is ready not answered invalid");
    if (filter_accepts != 0) fail("filter accessed before it was ready");
  endtask

  task automatic t_isolated();
    // home data that matches no entry is acknowledged, snoops answer poisoned
    line_addr_t a = line_at(22, 1);
    htxn_t t;
    cfg.isolated <= 1'b1;
    cycles(2);
    t = '{kind: H_PROXY_READ, step: HS_DATA_SENT, addr: a, txn: '{space: TAG_IN, index: 6'd9},
          own: 0, to_export: 0, home_tag: 8'hE7, snoop_beats: 0, snoop_data: 0,
          snoop_shared: 0, snoop_poison: 0, answered: 1, wb_beats: 0, wb_cancel: 0,
          snoop_value: 0};
    htxn.push_back(t);
    for (int b = 0; b < 2; b++) begin
      fab_dat_t d = '0;
      d.op = FDAT_DATA;
      d.dst = NODE_BRIDGE;
      d.src = HOME_NODE;
      d.tag = 8'h49;
      d.home_tag = 8'hE7;
      d.state = 2'(GRANT_E);
      d.beat = 1'(b);
      d.addr = a;
      q_fp_it_dat.push_back(d);
    end
    home_local_request(line_at(22, 2), 1);
    wait_idle();
    if (home_compacks != 1) fail("isolated bridge did not acknowledge unmatched home data");
    if (local_results.size() != 1 || !local_results[0].snoop_poison)
      fail("isolated bridge did not answer a snoop poisoned");
    if (snoops_seen != 0 || it_link_flits != 0) fail("isolated bridge sent link traffic");
  endtask

  task automatic t_isolated_sink_full(bit evict);
    // more unmatched home data than the CompAck sink holds, with the bridge's
    // responses stalled, so that the sink fills and later data must wait
    localparam int LINES = 10;
    cfg.isolated <= 1'b1;
    home_rsp_stall = 1;
    cycles(2);
    for (int n = 0; n < LINES; n++) begin
      line_addr_t a = line_at(25, n + 1);
      home_tag_t ht = home_tag_t'(8'hC0 + n);
      tag_t txn = evict ? '{space: TAG_EVICT, index: 6'(n)} : '{space: TAG_IN, index: 6'(n + 20)};
      htxn_t t = '{kind: H_PROXY_READ, step: HS_DATA_SENT, addr: a, txn: txn, own: 0,
                   to_export: 0, home_tag: ht, snoop_beats: 0, snoop_data: 0, snoop_shared: 0,
                   snoop_poison: 0, answered: 1, wb_beats: 0, wb_cancel: 0, snoop_value: 0};
      htxn.push_back(t);
      for (int b = 0; b < 2; b++) begin
        fab_dat_t d = '0;
        d.op = FDAT_DATA;
        d.dst = NODE_BRIDGE;
        d.src = HOME_NODE;
        d.tag = txn;
        d.home_tag = ht;
        d.state = 2'(GRANT_E);
        d.beat = 1'(b);
        d.addr = a;
        q_fp_it_dat.push_back(d);
      end
    end
    cycles(200);
    if (home_compacks != 0) fail("CompAck sent while the response port was stalled");
    home_rsp_stall = 0;
    wait_idle();
    if (home_compacks != LINES)
      fail($sformatf("isolated bridge acknowledged %0d of %0d unmatched home data lines",
                     home_compacks, LINES));
    if (snoops_seen != 0 || it_link_flits != 0) fail("isolated bridge sent link traffic");
  endtask

  task automatic t_link_down();
    // the requester's link fails while its read is at the home agent
    int e;
    line_addr_t a = line_at(23, 1);
    r_read(a, 0, e);
    wait_for(proxy_reads, 1);
    link_usable <= 1'b0;
    wait_for(home_compacks, 1);
    cycles(50);
    if (rctx[e].beats != 0) fail("data sent over a link that is down");
    expect_filter(a, 0, 0);
    rctx[e].kind = R_FREE;
    link_usable <= 1'b1;
    wait_idle();
  endtask

  task automatic t_link_down_dat_full();
    // The link's data queue is full when the read's data job reaches it, and
    // then the link fails. The entry must still acknowledge the home and free.
    localparam int DRAIN_LIMIT = 200;
    int e;
    int waited = 0;
    line_addr_t a = line_at(24, 1);
    link_dat_full = 1;
    r_read(a, 0, e);
    while (!it_ls_dat.valid) begin
      if (waited++ > 5000) $fatal(1, "watchdog: the read's data never reached the link");
      @(posedge clk);
    end
    cycles(10);
    link_usable <= 1'b0;
    waited = 0;
    while (home_compacks < 1 && waited < DRAIN_LIMIT) begin
      waited++;
      @(posedge clk);
    end
    if (home_compacks != 1)
      fail($sformatf("entry waiting on a dead link sent no CompAck within %0d cycles", DRAIN_LIMIT));
    cycles(20);
    for (int i = 0; i < IN_ENTRIES; i++)
    if (u_in_tracker.entry_q[i].state != 0)
      fail($sformatf("request entry %0d still busy after the link failed", i));
    for (int k = 0; k < ACK_ENTRIES; k++)
    if (u_in_tracker.u_ack_table.entry_q[k].state != 0)
      fail($sformatf("CompAck table entry %0d still busy after the link failed", k));
    if (rctx[e].beats != 0) fail("data sent over a link that is down");
    expect_filter(a, 0, 0);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    rctx[e].kind = R_FREE;
    link_dat_full = 0;
    link_usable <= 1'b1;
    wait_idle();
  endtask

  task automatic t_stress_pool();
    // enough reads to use every request entry, REQ credit and CompAck entry
    int e;
    int issued = 0;
    int peak_entries = 0;
    r_ack_delay = 40;
    while (issued < 300) begin
      if (r_alloc() >= 0) begin
        r_read(line_at(40 + issued % 200, 1 + issued / 200), issued[0], e);
        issued++;
      end
      @(posedge clk);
      peak_entries = (link_req_credits(SOCKETS) - req_credits > peak_entries) ?
          link_req_credits(SOCKETS) - req_credits : peak_entries;
    end
    wait_idle(100000);
    $display("stress: %0d reads, at most %0d REQ credits in use", issued, peak_entries);
    if (peak_entries < 32) fail("stress did not load the request entries");
  endtask

  task automatic t_not_home();
    int e;
    r_read(REMOTE_HOMED + 9, 0, e);
    wait_idle();
    if (err_not_home != 1 || err_comp_seen != 1) fail("request for a line not homed here not refused");
  endtask

  task automatic t_random(int ops);
    line_addr_t lines[8];
    int reads = 0;
    int writebacks = 0;
    int locals = 0;
    // set 30 starts almost full, so its lines evict each other
    for (int w = 0; w < FILTER_WAYS; w++) preload_remote(line_at(30, 200 + w), ST_S, w, w[0]);
    for (int k = 0; k < 8; k++) lines[k] = line_at((k < 5) ? 30 : 31, 1 + k);
    for (int n = 0; n < ops; n++) begin
      int k = $urandom_range(7);
      int kind = $urandom_range(9);
      int e;
      line_addr_t a = lines[k];
      if (kind < 5) begin
        r_read(a, kind[0], e);
        reads++;
      end else if (kind < 7) begin
        if ((rst_of(a) == ST_M || rst_of(a) == ST_O) && !r_line_busy(a)) begin
          r_writeback(a, e);
          writebacks++;
        end
      end else begin
        home_local_request(a, kind[0]);
        locals++;
      end
      cycles($urandom_range(12));
    end
    wait_idle(100000);
    $display("random: %0d reads, %0d writebacks, %0d local requests, %0d victims, %0d link snoops",
             reads, writebacks, locals, victims, snoops_seen);
    if (reads == 0 || writebacks == 0 || locals == 0 || victims == 0)
      fail("random mix did not reach every kind of operation");
  endtask

  task automatic t_compack_before_move();
    // The move into the CompAck table waits on the filter port while the
    // requester's CompAck comes back at once, so the CompAck entry must exist
    // from the first data flit. Then the table is filled and one more read is
    // granted.
    int e;
    int f[40];
    line_addr_t a = line_at(24, 1);
    r_ack_delay = 0;
    filter_hold_it = 1;
    r_read(a, 0, e);
    for (int c = 0; c < 2000 && rctx[e].kind != R_FREE; c++) @(posedge clk);
    cycles(30);
    if (home_compacks != 0) fail("home CompAck sent before the move into the CompAck table");
    filter_hold_it = 0;
    wait_idle();
    if (home_compacks != 1) fail("CompAck that came before the move was lost");
    r_hold_acks = 1;
    for (int k = 0; k < 40; k++) r_read(line_at(25 + k, 1), 0, f[k]);
    cycles(600);
    if (it_link_flits != 2 + 2 * ACK_ENTRIES)
      fail($sformatf("%0d data flits sent with the CompAck table full, expected %0d",
                     it_link_flits - 2, 2 * ACK_ENTRIES));
    r_hold_acks = 0;
    wait_idle();
    if (home_compacks != 41) fail("not every grant was acknowledged to the home agent");
  endtask

  task automatic t_snoop_misses_queued_wb();
    // The first search misses the writeback that is still queued; the second
    // one, after the combined response, finds its data and takes it, so the
    // outbound tracker answers and the entry sends no reply of its own.
    line_addr_t a = REMOTE_HOMED + 11;
    line_addr_t b = REMOTE_HOMED + 12;
    link_msg_t s = '0;
    ot_none_count[a] = 1;
    ot_answer[a] = SRCH_DATA;
    ot_none_count[b] = 1;
    ot_busy_count[b] = 3;
    ot_answer[b] = SRCH_DATA;
    s.socket = REMOTE;
    s.vc = VC_SNP;
    s.op = OP_W'(LSNP_INV);
    s.addr = a;
    s.src_tag = '{space: TAG_SNP, index: 6'd7};
    q_it_snp.push_back(s);
    s.addr = b;
    s.src_tag = '{space: TAG_SNP, index: 6'd8};
    q_it_snp.push_back(s);
    wait_idle();
    if (remote_snoop_replies != 0 || remote_snoop_reply_data.size() != 0)
      fail("remote snoop answered itself although the writeback data was taken");
    if (ot_line_searches[a] != 2) fail($sformatf("line searched %0d times, expected 2", ot_line_searches[a]));
    if (ot_line_searches[b] != 5) fail($sformatf("busy line searched %0d times, expected 5", ot_line_searches[b]));
    if (local_snoops != 2) fail("remote snoops not broadcast to the local agents");
  endtask

  task automatic t_snoop_holds_wb_data();
    // The first search of every snoop finds writeback data and holds it. The
    // fabric takes a bridge snoop only one cycle in eight, so the broadcasts
    // are late. The data is handed over after the combined response with the
    // state the broadcast left, and dirty data from the broadcast replaces it.
    line_addr_t a = REMOTE_HOMED + 21;  // no other copy
    line_addr_t b = REMOTE_HOMED + 22;  // another cache keeps S
    line_addr_t c = REMOTE_HOMED + 23;  // another cache holds the line dirty
    line_addr_t d = REMOTE_HOMED + 24;  // writeback data arrives after the first search
    link_msg_t s = '0;
    local_snoop_stall = 1;
    ot_answer[a] = SRCH_DATA;
    ot_answer[b] = SRCH_DATA;
    local_state[b] = ST_S;
    ot_answer[c] = SRCH_DATA;
    local_state[c] = ST_M;
    local_value[c] = 64'hC0DE_0000_0000_0023;
    ot_none_count[d] = 1;
    ot_answer[d] = SRCH_DATA;
    local_state[d] = ST_S;
    s.socket = REMOTE;
    s.vc = VC_SNP;
    s.op = OP_W'(LSNP_INV);
    s.addr = a;
    s.src_tag = '{space: TAG_SNP, index: 6'd9};
    q_it_snp.push_back(s);
    s.op = OP_W'(LSNP_SHARED);
    s.addr = b;
    s.src_tag = '{space: TAG_SNP, index: 6'd10};
    q_it_snp.push_back(s);
    s.op = OP_W'(LSNP_INV);
    s.addr = c;
    s.src_tag = '{space: TAG_SNP, index: 6'd11};
    q_it_snp.push_back(s);
    s.op = OP_W'(LSNP_SHARED);
    s.addr = d;
    s.src_tag = '{space: TAG_SNP, index: 6'd12};
    q_it_snp.push_back(s);
    wait_idle();
    local_snoop_stall = 0;
    if (!ot_hand.exists(a) || ot_hand[a] != HAND_SEND || ot_hand_meta[a] != 2'(DMETA_SNP_I))
      fail("held data of a line with no other copy not sent with state I");
    if (!ot_hand.exists(b) || ot_hand[b] != HAND_SEND || ot_hand_meta[b] != 2'(DMETA_SNP_S))
      fail("held data of a line with a sharer left not sent with state S");
    if (!ot_hand.exists(c) || ot_hand[c] != HAND_DROP)
      fail("held data not dropped for the broadcast's dirty data");
    if (!ot_hand.exists(d) || ot_hand[d] != HAND_AT_ONCE || ot_hand_meta[d] != 2'(DMETA_SNP_S))
      fail("data taken by the second search not sent with the broadcast's state");
    if (remote_snoop_replies != 0) fail("snoop whose data was taken answered without data");
    if (remote_snoop_reply_data.size() != 2) fail("broadcast data of the dirty line not sent");
    else begin
      if (remote_snoop_reply_data[0].tag.space != TAG_SNP ||
          remote_snoop_reply_data[0].tag.index != 6'd11)
        fail("broadcast data sent to a wrong snoop");
      if (beat_value(remote_snoop_reply_data[0].data) != 64'hC0DE_0000_0000_0023)
        fail("broadcast data wrong");
      if (remote_snoop_reply_data[0].meta != 2'(DMETA_SNP_I)) fail("broadcast data meta wrong");
    end
    if (local_snoops != 4) fail("remote snoops not broadcast to the local agents");
  endtask

  task automatic t_snoop_shared_state();
    // A local agent holds a remote line in E and answers a shared snoop with
    // SnpRspS, and an invalidating snoop of another line finds no copy.
    line_addr_t a = REMOTE_HOMED + 25;
    line_addr_t b = REMOTE_HOMED + 26;
    link_msg_t s = '0;
    local_state[a] = ST_E;
    s.socket = REMOTE;
    s.vc = VC_SNP;
    s.op = OP_W'(LSNP_SHARED);
    s.addr = a;
    s.src_tag = '{space: TAG_SNP, index: 6'd13};
    q_it_snp.push_back(s);
    s.op = OP_W'(LSNP_INV);
    s.addr = b;
    s.src_tag = '{space: TAG_SNP, index: 6'd14};
    q_it_snp.push_back(s);
    wait_idle();
    if (remote_snoop_replies != 2) fail("expected two snoop responses without data");
    foreach (remote_snoop_reply_msgs[i]) begin
      link_msg_t m = remote_snoop_reply_msgs[i];
      if (m.addr == a && (link_rsp_op_e'(m.op) != LRSP_SNP_S || m.state != 2'(SNPST_S)))
        fail("shared snoop of an E line not answered LRSP_SNP_S with state S");
      if (m.addr == b && (link_rsp_op_e'(m.op) != LRSP_SNP_I || m.state != 2'(SNPST_I)))
        fail("invalidating snoop not answered LRSP_SNP_I with state I");
    end
    if (local_state[a] != ST_S) fail("local agent did not keep a shared copy");
  endtask

  task automatic t_xsnp_write_before_answer();
    // A foreign SnpInv takes the remote owner's data. Its filter write is held
    // off, so the answer must wait for it. Then the remote socket reads the
    // line again and the filter must record it.
    int e;
    line_addr_t a = line_at(26, 1);
    preload_remote(a, ST_M, 2);
    home_local_request(a, 1);
    wait_for(snoop_data_replies, 1);
    filter_hold_xs = 1;
    cycles(60);
    if (local_results.size() != 0) fail("foreign snoop answered before its filter write");
    filter_hold_xs = 0;
    for (int c = 0; c < 2000 && local_results.size() == 0; c++) @(posedge clk);
    r_read(a, 0, e);
    wait_idle();
    if (local_results.size() != 1 || !local_results[0].snoop_data)
      fail("foreign snoop did not forward the owner's data");
    expect_filter(a, 1, 1);
  endtask

  task automatic t_victim_before_lookup();
    // B's self-snoop looks up first and takes the way of A, while the
    // self-snoop of the read of A is waiting for its own lookup. Both reads
    // must complete and the victim assertion must not fire.
    int e;
    int f;
    line_addr_t a = line_at(28, 3);
    line_addr_t b = line_at(28, 4);
    fill_set(28, a, ST_S);
    filter_hold_xs = 1;
    r_read(b, 0, e);
    r_read(a, 0, f);
    for (int c = 0; c < 2000 && local_results.size() == 0 &&
         !(u_export_snoop.ctx_busy[0] && u_export_snoop.ctx_busy[1]); c++)
      @(posedge clk);
    cycles(2);
    filter_hold_xs = 0;
    wait_idle();
    if (victims_of_unpinned == 0) fail("victim never matched a snoop context before its lookup");
    // the back-invalidation of A leaves no remote sharer, so A may be granted E
    if (rctx[e].grant != GRANT_S && rctx[e].grant != GRANT_E) fail("read of B not granted");
    if (rctx[f].grant != GRANT_S && rctx[f].grant != GRANT_E) fail("read of A not granted");
    expect_filter(a, 1, rctx[f].grant == GRANT_E);
    expect_filter(b, 1, rctx[e].grant == GRANT_E);
  endtask

  task automatic t_snoop_after_victim_write();
    // R's read of V is at the home agent, which holds its snoop of the bridge.
    // B's read takes the way of V, the back-invalidation takes R's dirty data
    // and waits for WbGo behind the read, and B's CompAck write replaces the
    // tag of V. The self-snoop of V then misses in the filter and must still
    // answer with the eviction's data.
    int e;
    int f;
    line_addr_t v = line_at(29, 3);
    line_addr_t b = line_at(29, 4);
    fill_set(29, v, ST_M);
    home_snoop_hold = 1;
    home_snoop_hold_line = v;
    r_read(v, 0, f);
    for (int c = 0; c < 2000 && htxn.size() == 0; c++) @(posedge clk);
    r_read(b, 0, e);
    wait_for(home_compacks, 1);
    cycles(20);
    home_snoop_hold = 0;
    wait_idle();
    if (rctx[f].grant == GRANT_ERR) fail("read of V completed with an error");
    if (home_snoop_data != 1) fail("self-snoop of V did not forward the eviction's data");
    if (mem_of(v) != ref_of(v)) fail("dirty data of V lost");
  endtask

  task automatic t_wb_stale_release_race();
    // A stale writeback reads the entry, a foreign SnpInv that checked the
    // line earlier writes it invalid, and then the writeback releases its pin
    // by writing back what it read. The filter must not record R again.
    int w;
    line_addr_t a = line_at(30, 9);
    int accepts;
    preload_remote(a, ST_S, 1);
    rstate[a] = ST_O;
    filter_hold_it = 1;
    r_writeback(a, w);
    cycles(20);
    r_hold_snoops = 1;
    home_local_request(a, 1);
    wait_for(snoops_seen, 1);
    accepts = it_filter_accepts;
    filter_hold_it = 0;
    wait_for(it_filter_accepts, accepts + 1);
    filter_hold_it = 1;
    r_hold_snoops = 0;
    for (int c = 0; c < 2000 && local_results.size() == 0; c++) @(posedge clk);
    filter_hold_it = 0;
    wait_idle();
    expect_filter(a, 0, 0);
  endtask

  task automatic t_bypass_move();
    // Three reads of one line on consecutive cycles, the owner moving into the
    // CompAck table in the cycle the third one allocates or the cycle before.
    line_addr_t a = line_at(27, 1);
    int move_same = 0;
    int move_before = 0;
    r_ack_delay = 0;
    for (int offset = 0; offset < 40; offset++) begin
      int e[3];
      r_read(a, 0, e[0]);
      for (int c = 0; c < 2000 && rctx[e[0]].kind != R_FREE; c++) @(posedge clk);
      wait_idle();
      filter_hold_it = 1;
      r_read(a, 0, e[0]);
      for (int c = 0; c < 2000 && u_in_tracker.entry_q[0].state != sfx_in_pkg::RQ_RD_MOVE &&
           u_in_tracker.entry_q[1].state != sfx_in_pkg::RQ_RD_MOVE; c++)
        @(posedge clk);
      r_read(a, 0, e[1]);
      r_read(a, 0, e[2]);
      cycles(offset % 8);
      filter_hold_it = 0;
      wait_idle();
    end
    move_same = bypass_move_same;
    move_before = bypass_move_before;
    $display("bypass events: move in the allocation cycle %0d, in the CAM cycle %0d", move_same,
             move_before);
    if (move_same == 0 || move_before == 0) fail("move not reached in both bypass cycles");
  endtask

  task automatic t_rsnp_rotate();
    // Every remote snoop entry busy and the fabric snoop port mostly stalled;
    // no snoop may wait far longer than a full round of the pool.
    int sent = 0;
    local_snoop_stall = 1;
    for (int n = 0; n < 1500; n++) begin
      if (snp_credits > 0 && q_it_snp.size() == 0) begin
        link_msg_t s = '0;
        s.socket = REMOTE;
        s.vc = VC_SNP;
        s.op = OP_W'(LSNP_SHARED);
        s.addr = REMOTE_HOMED + 64 + sent;
        s.src_tag = '{space: TAG_SNP, index: ENTRY_W'(sent % 32)};
        q_it_snp.push_back(s);
        sent++;
      end
      @(posedge clk);
    end
    local_snoop_stall = 0;
    wait_idle();
    $display("rotation: %0d snoops, longest snoop took %0d cycles", sent,
             rsnp_worst_wait);
    if (rsnp_worst_wait > 600) fail("a remote snoop entry waited too long for its turn");
  endtask

  // ---------------------------------------------------------------------------
  // FOREIGN SNOOP DATA FROM THE OWNER
  // ---------------------------------------------------------------------------
  int xs_snoop_beats = 0;
  int xs_snoop_beats_poisoned = 0;

  always @(posedge clk) begin
    if (rst_n && xs_fp_dat.valid && xs_fp_dat.ready && xs_fp_dat.data.op == FDAT_SNP_DATA) begin
      xs_snoop_beats++;
      if (xs_fp_dat.data.poison) xs_snoop_beats_poisoned++;
    end
  end

  // The owner's answer to the held snoop of line a, sent by the test itself.
  task automatic take_held_snoop(line_addr_t a, output link_msg_t s);
    for (int c = 0; c < 2000 && r_snoop_q.size() == 0; c++) @(posedge clk);
    if (r_snoop_q.size() == 0) $fatal(1, "watchdog: no snoop of line %h reached the remote", a);
    s = r_snoop_q[0].msg;
    void'(r_snoop_q.pop_front());
    if (s.addr != a || s.op != OP_W'(LSNP_INV) || s.src_tag.space != TAG_SNP)
      fail("foreign SnpInv of the owned line expected at the remote");
  endtask

  task automatic t_foreign_owner_beats();
    // The owner's two data flits arrive apart. The home must get both beats of
    // the owner's line, state I, and the filter ends invalid.
    link_msg_t s;
    line_addr_t a = line_at(40, 1);
    longint unsigned v;
    preload_remote(a, ST_M, 0);
    v = rvalue[a];
    r_hold_snoops = 1;
    home_local_request(a, 1);
    take_held_snoop(a, s);
    begin
      link_dat_t d;
      d.socket = REMOTE;
      d.tag = s.src_tag;
      d.meta = DMETA_SNP_I;
      d.beat = 1'b0;
      d.data = make_beat(v, a, 1'b0);
      q_xs_dat.push_back(d);
      cycles(30);
      d.beat = 1'b1;
      d.data = make_beat(v, a, 1'b1);
      q_xs_dat.push_back(d);
    end
    rstate[a] = ST_I;
    r_hold_snoops = 0;
    wait_idle();
    if (local_results.size() != 1 || !local_results[0].snoop_data)
      fail("SnpInv of a remote M owner not answered with its data");
    else begin
      if (local_results[0].snoop_value != v) fail("snoop data is not the owner's line");
      if (local_results[0].snoop_shared) fail("SnpInv answered with state S");
    end
    if (xs_snoop_beats != 2) fail($sformatf("%0d snoop data beats to the home, expected 2", xs_snoop_beats));
    expect_filter(a, 0, 0);
  endtask

  task automatic t_foreign_owner_poison();
    // The owner answers with poisoned data. The home must get a poisoned answer
    // (SnpPoison, or SnpData with poison on both beats) and never clean data.
    link_msg_t s;
    line_addr_t a = line_at(41, 1);
    longint unsigned old;
    old = mem_of(a);
    preload_remote(a, ST_M, 0);
    r_hold_snoops = 1;
    home_local_request(a, 1);
    take_held_snoop(a, s);
    r_send_data(s.src_tag, DMETA_POISON, rvalue[a], a, 1);
    rstate[a] = ST_I;
    r_hold_snoops = 0;
    wait_idle();
    if (local_results.size() != 1) fail("foreign snoop not answered");
    else if (!(local_results[0].snoop_poison ||
               (xs_snoop_beats == 2 && xs_snoop_beats_poisoned == 2)))
      fail("poisoned owner data reached the home unpoisoned");
    if (xs_snoop_beats != xs_snoop_beats_poisoned) fail("clean snoop data beat from poisoned data");
    expect_filter(a, 0, 0);
    // the line's value is lost with the poison, memory keeps what the home holds
    if (local_results.size() == 1 && local_results[0].snoop_poison && mem_of(a) != old)
      fail("memory changed on a poisoned snoop answer");
    ref_value[a] = mem_of(a);
  endtask

  task automatic t_link_rsp_share();
    // Error completions of request entries and remote snoop answers share the
    // link RSP port under backpressure, so a stalled message meets a ready one
    // of the other source. The stability check must see every stall held.
    int reads = 0;
    int snoops = 0;
    for (int n = 0; n < 2000; n++) begin
      int e;
      if (n % 2 == 0 && r_alloc() >= 0 && q_it_req.size() < 2) begin
        r_read(REMOTE_HOMED + 256 + (n % 512), n[1], e);
        reads++;
      end
      if (snp_credits > 0 && q_it_snp.size() == 0) begin
        link_msg_t s = '0;
        s.socket = REMOTE;
        s.vc = VC_SNP;
        s.op = OP_W'(LSNP_SHARED);
        s.addr = REMOTE_HOMED + 1024 + snoops;
        s.src_tag = '{space: TAG_SNP, index: ENTRY_W'(snoops % 32)};
        q_it_snp.push_back(s);
        snoops++;
      end
      @(posedge clk);
    end
    wait_idle();
    $display("link response sharing: %0d error completions, %0d snoop answers", reads, snoops);
    if (err_comp_seen != reads) fail("an error completion was lost");
    if (remote_snoop_replies != snoops) fail("a remote snoop answer was lost");
  endtask

  function automatic bit r_line_busy(line_addr_t a);
    for (int e = 0; e < 64; e++) if (rctx[e].kind != R_FREE && rctx[e].addr == a) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_miss";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("snoop_delay=%d", r_snoop_delay));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    for (int e = 0; e < 64; e++) rctx[e].kind = R_FREE;
    for (int s = 0; s < PIN_SLOTS; s++) pin_valid[s] = 1'b0;
`ifndef SFX_TB_RTL_FILTER
    filter_ready = 1'b0;
`endif
    rst_n = 1'b0;
    cycles(5);
    rst_n <= 1'b1;
    cycles(2);
    if (test_name == "snoop_before_ready") t_snoop_before_ready();
`ifdef SFX_TB_RTL_FILTER
    for (int c = 0; c < 3 * FILTER_SETS && !filter_ready; c++) @(posedge clk);
    if (!filter_ready) $fatal(1, "watchdog: filter sweep did not end");
`else
    cycles(FILTER_SWEEP);
    filter_ready <= 1'b1;
`endif
    cycles(5);
    case (test_name)
      "read_miss": t_read_miss();
      "read_hit_sharer": t_read_hit_sharer();
      "rdown_remote_owner": t_rdown_remote_owner();
      "compack_table": t_compack_table();
      "wb_owner": t_wb_owner();
      "wb_stale": t_wb_stale();
      "wb_cancel": t_wb_cancel();
      "dr6_owner_writeback": t_dr6();
      "dr8_wb_cross_snoop": t_dr8();
      "evict_dirty": t_evict_dirty();
      "evict_before_wb": t_evict_before_wb();
      "snoop_under_evict": t_snoop_under_evict();
      "foreign_miss": t_foreign_miss();
      "foreign_hit": t_foreign_hit();
      "same_line_order": t_same_line_order();
      "bypass_retire_same_cycle": t_bypass(1);
      "bypass_retire_cycle_before": t_bypass(0);
      "remote_snoop": t_remote_snoop();
      "not_home": t_not_home();
      "snoop_before_ready": begin
      end
      "isolated": t_isolated();
      "isolated_sink_full": t_isolated_sink_full(0);
      "isolated_evict_data": t_isolated_sink_full(1);
      "link_down": t_link_down();
      "link_down_dat_full": t_link_down_dat_full();
      "stress_pool", "stress_pool_bp": t_stress_pool();
      "compack_before_move": t_compack_before_move();
      "snoop_misses_queued_wb": t_snoop_misses_queued_wb();
      "snoop_holds_wb_data": t_snoop_holds_wb_data();
      "snoop_shared_state": t_snoop_shared_state();
      "xsnp_write_before_answer": t_xsnp_write_before_answer();
      "bypass_move": t_bypass_move();
      "victim_before_lookup": t_victim_before_lookup();
      "wb_stale_release_race": t_wb_stale_release_race();
      "snoop_after_victim_write": t_snoop_after_victim_write();
      "rsnp_rotate_bp": t_rsnp_rotate();
      "foreign_owner_beats": t_foreign_owner_beats();
      "foreign_owner_poison": t_foreign_owner_poison();
      "link_rsp_share_bp": t_link_rsp_share();
      default: begin
        if (test_name.len() >= 6 && test_name.substr(0, 5) == "random") t_random(400);
        else $fatal(1, "unknown test %s", test_name);
      end
    endcase
    check_final();
    $display("cycles %0d, tracker group clock enables %0d of %0d group-cycles, %0d stalled outputs held",
             cycle, group_enabled_cycles, cycle * GROUPS, stall_checks);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
