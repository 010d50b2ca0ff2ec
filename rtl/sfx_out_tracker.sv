// Outbound tracker: home for remote-homed lines toward the local caching agents.
module sfx_out_tracker
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter  int SOCKETS    = 2,
    parameter  int ENTRIES    = OUT_ENTRIES,  // 64 is the only shipped size
    localparam int LINKS      = SOCKETS - 1,
    localparam int ERR_EVENTS = 6             // one per error condition
) (
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,
    input logic [LINKS-1:0] link_usable,
    output logic [GROUPS-1:0] group_req,
    input logic [GROUPS-1:0] group_clk,
    sfx_req_arb_if.arbiter arb,
    sfx_stream_if.dst fab_rsp_in,
    sfx_stream_if.dst fab_dat_in,
    sfx_stream_if.src fab_rsp_out,
    sfx_stream_if.src fab_dat_out,
    sfx_stream_if.src link_req,
    sfx_stream_if.src link_rsp,
    sfx_stream_if.src link_dat,
    sfx_stream_if.dst link_rsp_in,
    sfx_stream_if.dst link_dat_in,
    sfx_search_if.responder search,
    output logic [MAX_SOCKETS-1:0] home_busy,  // an entry is open toward the socket
    output err_event_t err[ERR_EVENTS]
);

  // A reduced build (ENTRIES below GROUPS) puts one entry in each of the
  // first ENTRIES groups and leaves the rest without entries.
  localparam int GROUP_ENTRIES = (ENTRIES >= GROUPS) ? ENTRIES / GROUPS : 1;
  localparam int USED_GROUPS = ENTRIES / GROUP_ENTRIES;

  if (ENTRIES > OUT_ENTRIES || (ENTRIES > GROUPS && ENTRIES % GROUPS != 0)) begin : g_bad_size
    $error("sfx_out_tracker: ENTRIES must be at most GROUPS or a multiple of GROUPS up to 64");
  end

  // ENTRY STATE
  out_info_t info_q[ENTRIES];
  out_ctrl_t ctrl_q[ENTRIES];
  out_info_t info_next;
  out_ctrl_t ctrl_next[ENTRIES];
  logic info_write[ENTRIES];
  line_addr_t entry_addr[ENTRIES];
  out_index_t entry_tail[ENTRIES];
  logic [ENTRIES-1:0] entry_free;
  logic [ENTRIES-1:0] entry_active;
  logic [ENTRIES-1:0] entry_next_valid;
  logic [ENTRIES-1:0] entry_touch;
  logic [ENTRIES-1:0] port_touch;
  logic [ENTRIES-1:0] wb_waiting;
  logic [ENTRIES-1:0] dead;
  logic [ENTRIES-1:0] snoop_dead;
  logic [MAX_LINKS-1:0] usable;
  logic [MAX_SOCKETS-1:0] socket_ok_q;  // socket reachable in the last cycle

  // ALLOCATION
  logic pool_room;
  logic grant_valid;
  logic [REQUESTER_W-1:0] grant_index;
  logic [REQUESTERS-1:0] grant;
  line_addr_t cam_addr;
  logic cam_hit;
  out_index_t cam_index;
  out_alloc_t alloc;
  // Allocation bypass events, read by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  logic bypass_retire_same_cycle;
  logic bypass_retire_cycle_before;
  logic bypass_handover;
  /* verilator lint_on UNUSEDSIGNAL */

  // RETIREMENT
  logic [ENTRIES-1:0] retire_want;
  logic [OUT_INDEX_W:0] retire_first;
  out_index_t retire_pick;
  out_index_t retire_start;  // one past the last pick
  out_retire_t retire_choice;
  out_retire_t retire;

  // SEARCH
  logic [ENTRIES-1:0] snoop_mask;
  line_addr_t snoop_addr;
  logic [ENTRIES-1:0] snoop_match;
  /* verilator lint_off UNUSEDSIGNAL */
  logic snoop_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  out_index_t snoop_index;
  logic [ENTRIES-1:0] pull_hit;
  logic [ENTRIES-1:0] end_hit;
  logic take_valid;
  out_index_t take_entry;
  socket_t take_socket;
  tag_t take_tag;
  logic [1:0] take_meta;
  search_hand_e take_hand;

  // INPUT EVENTS
  logic link_rsp_held;
  /* verilator lint_off UNUSEDSIGNAL */
  link_msg_t link_rsp_q;  // the VC, state and poison are not read
  /* verilator lint_on UNUSEDSIGNAL */
  logic link_dat_held;
  link_dat_t link_dat_q;
  logic [ENTRIES-1:0] ack_waiting;
  tag_t fab_rsp_tag;
  logic [ENTRIES-1:0] wb_match;
  logic [OUT_INDEX_W:0] wb_match_first;
  logic wb_match_hit;
  out_index_t wb_match_index;
  out_index_t link_rsp_entry;
  out_index_t link_dat_entry;
  logic comp_ack_valid;
  logic comp_ack_bad;
  logic wb_push_valid;
  logic wb_push_bad;
  logic wb_full;
  logic wb_pop_valid;
  logic wb_head_valid;
  out_index_t wb_pop_entry;
  logic wb_pop_beat;
  logic wb_pop_cancel;
  logic link_rsp_ok;
  logic link_rsp_valid;
  logic link_rsp_bad;
  logic link_rsp_remote_error;
  logic link_dat_ok;
  logic link_dat_valid;
  logic link_dat_bad;
  logic link_dat_last;
  grant_e line_grant;

  // TAG RAMS
  localparam int RAM_ADDR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  logic pull_write;
  out_snoop_dst_t snoop_write_data;
  logic data_tag_read;
  out_index_t data_tag_entry;
  tag_t data_pull_tag;
  out_snoop_dst_t snoop_dst;
  logic cancel_tag_read;
  out_index_t cancel_tag_entry;
  tag_t cancel_pull_tag;

  // SENDS
  logic link_req_pick_valid;
  out_index_t link_req_pick_entry;
  logic link_rsp_pick_valid;
  out_index_t link_rsp_pick_entry;
  logic fab_rsp_pick_valid;
  out_index_t fab_rsp_pick_entry;
  logic fab_dat_done_valid;
  out_index_t fab_dat_done_entry;
  logic fab_dat_done_drained;
  line_addr_t fab_dat_done_addr;
  logic link_dat_done_valid;
  out_index_t link_dat_done_entry;
  logic link_dat_done_snoop;
  logic [ENTRIES-1:0] link_hold;
  logic [ENTRIES-1:0] link_req_offered;
  logic link_req_room;
  logic link_rsp_room;
  logic fab_rsp_room;
  logic fab_dat_ending;
  logic link_dat_ending;
  logic alloc_may_join;

  // ERRORS
  logic [ERR_EVENTS-1:0] err_event;
  err_code_e err_code[ERR_EVENTS];
  line_addr_t err_addr[ERR_EVENTS];

  // ---------------------------------------------------------------------------
  // ENTRY TABLE
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < USED_GROUPS; g++) begin : g_group
    logic      bank_info_write[GROUP_ENTRIES];
    out_info_t bank_info_next [GROUP_ENTRIES];
    out_ctrl_t bank_ctrl_next [GROUP_ENTRIES];
    out_info_t bank_info_q    [GROUP_ENTRIES];
    out_ctrl_t bank_ctrl_q    [GROUP_ENTRIES];

    for (genvar i = 0; i < GROUP_ENTRIES; i++) begin : g_entry
      assign bank_info_write[i]        = info_write[g*GROUP_ENTRIES+i];
      assign bank_info_next[i]         = info_next;
      assign bank_ctrl_next[i]         = ctrl_next[g*GROUP_ENTRIES+i];
      assign info_q[g*GROUP_ENTRIES+i] = bank_info_q[i];
      assign ctrl_q[g*GROUP_ENTRIES+i] = bank_ctrl_q[i];
    end

    sfx_out_entry_bank #(
        .SIZE(GROUP_ENTRIES)
    ) u_bank (
        .group_clk (group_clk[g]),
        .rst_n     (rst_n),
        .info_write(bank_info_write),
        .info_next (bank_info_next),
        .ctrl_next (bank_ctrl_next),
        .info_q    (bank_info_q),
        .ctrl_q    (bank_ctrl_q)
    );

    // A group's clock must run for reset and for every edge that changes one
    // of its entries. Every request below comes from flops through a short
    // decode, because the clock gate's enable has little of the cycle left.
    assign group_req[g] = !rst_n ||
        |(entry_touch[g*GROUP_ENTRIES+:GROUP_ENTRIES] | port_touch[g*GROUP_ENTRIES+:GROUP_ENTRIES]);
  end

  for (genvar g = USED_GROUPS; g < GROUPS; g++) begin : g_empty_group
    assign group_req[g] = !rst_n;
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_addr[e] = info_q[e].addr;
      entry_tail[e] = ctrl_q[e].tail;
      entry_free[e] = ctrl_q[e].state == OS_FREE;
      entry_active[e] = ctrl_q[e].state != OS_FREE && ctrl_q[e].state != OS_PARKED;
      entry_next_valid[e] = ctrl_q[e].next_valid;
      wb_waiting[e] = ctrl_q[e].state == OS_WB_DATA_WAIT;
      ack_waiting[e] = ctrl_q[e].state == OS_RD_ACK_WAIT;
      dead[e] = !entry_free[e] && !socket_ok_q[info_q[e].home];
      snoop_dead[e] = !socket_ok_q[ctrl_q[e].snoop_socket];
    end
  end

  assign usable = MAX_LINKS'(link_usable);

  // OPEN ENTRIES BY HOME
  // The power manager holds a link while this is set for the socket behind
  // it. A read whose data has come owes its CompAck to the home after its
  // credits are back, so the link's own credit check does not cover it.
  logic [MAX_SOCKETS-1:0] home_busy_next;

  always_comb begin
    for (int s = 0; s < MAX_SOCKETS; s++) begin
      home_busy_next[s] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (!entry_free[e] && info_q[e].home == socket_t'(s)) begin
          home_busy_next[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_busy <= '0;
    end else begin
      home_busy <= home_busy_next;
    end
  end

  // REACHABLE SOCKETS
  // Entries see a lost link or isolation one cycle late, to keep the link
  // decode off the path from the configuration to the clock gates. The
  // senders still gate their queue heads with the link status of the
  // current cycle, so nothing is offered to a link after it falls.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      socket_ok_q <= '0;
    end else begin
      for (int s = 0; s < MAX_SOCKETS; s++) begin
        socket_ok_q[s] <= !cfg.isolated && link_ok(usable, cfg.socket_id, socket_t'(s), SOCKETS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION
  // ---------------------------------------------------------------------------
  sfx_out_alloc_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (arb.valid),
      .enable        (pool_room),
      .rotate_quantum(cfg.rotate_quantum),
      .grant_valid   (grant_valid),
      .grant_index   (grant_index),
      .grant         (grant)
  );

  assign arb.pop = grant;

  sfx_out_alloc #(
      .ENTRIES(ENTRIES)
  ) u_alloc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .grant_valid               (grant_valid),
      .grant_op                  (arb.req[grant_index].op),
      .grant_addr                (arb.req[grant_index].addr),
      .grant_src                 (arb.req[grant_index].src),
      .grant_txn                 (arb.req[grant_index].txn),
      .grant_home                (arb.home[grant_index]),
      .pool_room                 (pool_room),
      .cam_addr                  (cam_addr),
      .cam_hit                   (cam_hit),
      .cam_index                 (cam_index),
      .free                      (entry_free),
      .next_valid                (entry_next_valid),
      .tail                      (entry_tail),
      .retire_choice             (retire_choice),
      .retire                    (retire),
      .alloc                     (alloc),
      .bypass_retire_same_cycle  (bypass_retire_same_cycle),
      .bypass_retire_cycle_before(bypass_retire_cycle_before),
      .bypass_handover           (bypass_handover),
      .may_join                  (alloc_may_join)
  );

  sfx_out_cam #(
      .ENTRIES(ENTRIES)
  ) u_cam (
      .addr       (entry_addr),
      .alloc_mask (entry_active),
      .alloc_addr (cam_addr),
      .alloc_hit  (cam_hit),
      .alloc_index(cam_index),
      .snoop_mask (snoop_mask),
      .snoop_addr (snoop_addr),
      .snoop_match(snoop_match),
      .snoop_hit  (snoop_hit),
      .snoop_index(snoop_index)
  );

  // ---------------------------------------------------------------------------
  // RETIRE PORT
  // ---------------------------------------------------------------------------
  // One entry retires per cycle, so the allocation stage has a single
  // retirement and hand-over to account for. The entry is chosen here one
  // cycle before it retires, and the retire register in the allocator adds
  // the allocation of the choosing cycle to the chosen list. An entry with a
  // take in flight is skipped, because it may have drained to the done state
  // in the search cycle and owes the snoop data from now on. The pick is
  // round robin, because entries can reach the done state as fast as one
  // retires and allocation reuses the lowest entries first.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retire_want[e] = ctrl_q[e].state == OS_DONE && !ctrl_q[e].snoop_pending &&
          !ctrl_q[e].snoop_held &&
          !(retire.valid && retire.entry == OUT_INDEX_W'(e)) &&
          !(take_valid && take_entry == OUT_INDEX_W'(e));
    end
  end

  assign retire_first = find_next(OUT_ENTRIES'(retire_want), retire_start);
  assign retire_pick = retire_first[OUT_INDEX_W-1:0];
  assign retire_choice = '{
          valid: retire_first[OUT_INDEX_W],
          entry: retire_pick,
          next_valid: ctrl_q[retire_pick].next_valid,
          next: ctrl_q[retire_pick].next,
          tail: ctrl_q[retire_pick].tail
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_start <= '0;
    end else begin
      if (retire_first[OUT_INDEX_W]) retire_start <= retire_pick + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FABRIC INPUTS
  // ---------------------------------------------------------------------------
  assign fab_rsp_tag = tag_t'(fab_rsp_in.data.tag);
  assign fab_rsp_in.ready = 1'b1;
  assign fab_dat_in.ready = !wb_full;

  assign comp_ack_valid = fab_rsp_in.valid && fab_rsp_in.data.op == FRSP_COMP_ACK &&
      fab_rsp_tag.space == TAG_OUT && ctrl_q[fab_rsp_tag.index].state == OS_RD_ACK_WAIT;
  assign comp_ack_bad = fab_rsp_in.valid && !comp_ack_valid;

  // WbGo carries only the agent's own tag, so writeback beats come back with
  // that tag and are matched on requester and tag among the entries that
  // wait for writeback data. The entry leaves that state only when the beat
  // leaves the FIFO, so a beat is also checked against the beats already
  // taken, and a repeated beat or a late cancel is logged instead of being
  // applied to an entry that may have retired by then.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      wb_match[e] = ctrl_q[e].state == OS_WB_DATA_WAIT && info_q[e].src == fab_dat_in.data.src &&
          info_q[e].txn == tag_t'(fab_dat_in.data.tag) &&
          (fab_dat_in.data.op == FDAT_WB_CANCEL ? ctrl_q[e].wb_pushed == 2'b00 :
                                                  !ctrl_q[e].wb_pushed[fab_dat_in.data.beat]);
    end
  end

  // An agent that reuses a tag while it is outstanding makes two entries
  // match, so the lowest one is taken rather than an OR of both indices.
  assign wb_match_first = find_first(OUT_ENTRIES'(wb_match));
  assign wb_match_hit = wb_match_first[OUT_INDEX_W];
  assign wb_match_index = wb_match_first[OUT_INDEX_W-1:0];

  assign wb_push_valid = fab_dat_in.valid && fab_dat_in.ready && wb_match_hit &&
      (fab_dat_in.data.op == FDAT_WB_DATA || fab_dat_in.data.op == FDAT_WB_CANCEL);
  assign wb_push_bad = fab_dat_in.valid && fab_dat_in.ready && !wb_push_valid;

  // ---------------------------------------------------------------------------
  // LINK INPUTS
  // ---------------------------------------------------------------------------
  // Link responses and data always sink. Each is held for one cycle and
  // acts from the register, so its clock request comes from a flop. Anything
  // that does not fit the entry's state then is dropped and logged.
  assign link_rsp_in.ready = 1'b1;
  assign link_dat_in.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_rsp_held <= 1'b0;
      link_dat_held <= 1'b0;
    end else begin
      link_rsp_held <= link_rsp_in.valid;
      link_dat_held <= link_dat_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_rsp_in.valid) link_rsp_q <= link_rsp_in.data;
    if (link_dat_in.valid) link_dat_q <= link_dat_in.data;
  end

  assign link_rsp_entry = link_rsp_q.dst_tag.index;
  assign link_dat_entry = link_dat_q.tag.index;

  always_comb begin
    out_state_e state;
    state = ctrl_q[link_rsp_entry].state;
    link_rsp_ok = 1'b0;
    if (link_rsp_q.dst_tag.space == TAG_OUT &&
        link_rsp_q.socket == info_q[link_rsp_entry].home) begin
      case (link_rsp_q.op)
        LRSP_ERR_COMP:
        link_rsp_ok = (state == OS_RD_WAIT && ctrl_q[link_rsp_entry].beats == 2'b00) ||
            state == OS_WB_PULL_WAIT;
        LRSP_WB_PULL: link_rsp_ok = state == OS_WB_PULL_WAIT;
        LRSP_WB_COMP: link_rsp_ok = state == OS_WB_PULL_WAIT || state == OS_WB_COMP_WAIT;
        default: link_rsp_ok = 1'b0;
      endcase
    end
  end

  assign link_rsp_valid = link_rsp_held && link_rsp_ok;
  assign link_rsp_bad = link_rsp_held && !link_rsp_ok;
  assign link_rsp_remote_error = link_rsp_valid && link_rsp_q.op == LRSP_ERR_COMP;

  assign link_dat_ok = link_dat_q.tag.space == TAG_OUT &&
      ctrl_q[link_dat_entry].state == OS_RD_WAIT &&
      !ctrl_q[link_dat_entry].beats[link_dat_q.beat] &&
      link_dat_q.socket == info_q[link_dat_entry].home;

  assign link_dat_valid = link_dat_held && link_dat_ok;
  assign link_dat_last = (ctrl_q[link_dat_entry].beats | (2'b01 << link_dat_q.beat)) == 2'b11;
  assign line_grant =
      (ctrl_q[link_dat_entry].err || grant_e'(link_dat_q.meta) == GRANT_ERR) ?
      GRANT_ERR : grant_e'(link_dat_q.meta);
  assign link_dat_bad = link_dat_held && !link_dat_ok;

  assign pull_hit = ENTRIES'(link_rsp_valid && link_rsp_q.op == LRSP_WB_PULL) << link_rsp_entry;
  assign end_hit = ENTRIES'(link_rsp_valid && link_rsp_q.op != LRSP_WB_PULL) << link_rsp_entry;

  // CLOCK REQUESTS OF THE INPUT EVENTS
  // Link events request their entry's clock from the input registers. A
  // CompAck or a writeback beat from the agent can only act on an entry that
  // waits for it, so such an entry keeps its group's clock running. The
  // writeback FIFO head asks as well, because link data can hold its pop.
  assign port_touch = (ENTRIES'(link_rsp_held) << link_rsp_entry) |
      (ENTRIES'(link_dat_held) << link_dat_entry) | ack_waiting | wb_waiting |
      (ENTRIES'(wb_head_valid) << wb_pop_entry);

  // ---------------------------------------------------------------------------
  // ENTRY CONTROL
  // ---------------------------------------------------------------------------
  sfx_out_entry_ctrl #(
      .ENTRIES(ENTRIES)
  ) u_ctrl (
      .info_q             (info_q),
      .ctrl_q             (ctrl_q),
      .alloc              (alloc),
      .retire             (retire),
      .comp_ack_valid     (comp_ack_valid),
      .comp_ack_entry     (fab_rsp_tag.index),
      .wb_push_valid      (wb_push_valid),
      .wb_push_entry      (wb_match_index),
      .wb_push_beat       (fab_dat_in.data.beat),
      .wb_push_cancel     (fab_dat_in.data.op == FDAT_WB_CANCEL),
      .wb_pop_valid       (wb_pop_valid),
      .wb_pop_entry       (wb_pop_entry),
      .wb_pop_beat        (wb_pop_beat),
      .wb_pop_cancel      (wb_pop_cancel),
      .link_rsp_valid     (link_rsp_valid),
      .link_rsp_entry     (link_rsp_entry),
      .link_rsp_op        (link_rsp_q.op),
      .link_dat_valid     (link_dat_valid),
      .link_dat_entry     (link_dat_entry),
      .link_dat_beat      (link_dat_q.beat),
      .link_dat_grant     (grant_e'(link_dat_q.meta)),
      .take_valid         (take_valid),
      .take_entry         (take_entry),
      .take_socket        (take_socket),
      .take_hand          (take_hand),
      .link_req_pick_valid(link_req_pick_valid),
      .link_req_pick_entry(link_req_pick_entry),
      .link_rsp_pick_valid(link_rsp_pick_valid),
      .link_rsp_pick_entry(link_rsp_pick_entry),
      .fab_rsp_pick_valid (fab_rsp_pick_valid),
      .fab_rsp_pick_entry (fab_rsp_pick_entry),
      .fab_dat_done_valid (fab_dat_done_valid),
      .fab_dat_done_entry (fab_dat_done_entry),
      .link_dat_done_valid(link_dat_done_valid),
      .link_dat_done_entry(link_dat_done_entry),
      .link_dat_done_snoop(link_dat_done_snoop),
      .alloc_may_join     (alloc_may_join),
      .link_req_room      (link_req_room),
      .link_rsp_room      (link_rsp_room),
      .fab_rsp_room       (fab_rsp_room),
      .fab_dat_ending     (fab_dat_ending),
      .link_dat_ending    (link_dat_ending),
      .dead               (dead),
      .snoop_dead         (snoop_dead),
      .link_hold          (link_hold),
      .link_req_offered   (link_req_offered),
      .info_write         (info_write),
      .entry_touch        (entry_touch),
      .info_next          (info_next),
      .ctrl_next          (ctrl_next)
  );

  // ---------------------------------------------------------------------------
  // TAG RAMS
  // ---------------------------------------------------------------------------
  // Tags that are written by one event and read only when a message is
  // built. The home's pull tag has one copy for the link data engine and one
  // for the WbCancel sender.
  assign pull_write = link_rsp_valid && link_rsp_q.op == LRSP_WB_PULL;
  assign snoop_write_data = '{tag: take_tag, meta: take_meta};

  sfx_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(TAG_W)
  ) u_pull_tag_data (
      .clk  (clk),
      .wen  (pull_write),
      .waddr(RAM_ADDR_W'(link_rsp_entry)),
      .wdata(link_rsp_q.src_tag),
      .ren  (data_tag_read),
      .raddr(RAM_ADDR_W'(data_tag_entry)),
      .rdata(data_pull_tag)
  );

  sfx_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(TAG_W)
  ) u_pull_tag_cancel (
      .clk  (clk),
      .wen  (pull_write),
      .waddr(RAM_ADDR_W'(link_rsp_entry)),
      .wdata(link_rsp_q.src_tag),
      .ren  (cancel_tag_read),
      .raddr(RAM_ADDR_W'(cancel_tag_entry)),
      .rdata(cancel_pull_tag)
  );

  sfx_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(out_snoop_dst_t))
  ) u_snoop_dst (
      .clk  (clk),
      .wen  (take_valid),
      .waddr(RAM_ADDR_W'(take_entry)),
      .wdata(snoop_write_data),
      .ren  (data_tag_read),
      .raddr(RAM_ADDR_W'(data_tag_entry)),
      .rdata(snoop_dst)
  );

  // ---------------------------------------------------------------------------
  // SENDS AND DATA
  // ---------------------------------------------------------------------------
  sfx_out_msg_send #(
      .SOCKETS(SOCKETS),
      .ENTRIES(ENTRIES)
  ) u_send (
      .clk                (clk),
      .rst_n              (rst_n),
      .info_q             (info_q),
      .ctrl_q             (ctrl_q),
      .dead               (dead),
      .socket_id          (cfg.socket_id),
      .usable             (usable),
      .link_req_pick_valid(link_req_pick_valid),
      .link_req_pick_entry(link_req_pick_entry),
      .link_rsp_pick_valid(link_rsp_pick_valid),
      .link_rsp_pick_entry(link_rsp_pick_entry),
      .fab_rsp_pick_valid (fab_rsp_pick_valid),
      .fab_rsp_pick_entry (fab_rsp_pick_entry),
      .link_req_room      (link_req_room),
      .link_rsp_room      (link_rsp_room),
      .fab_rsp_room       (fab_rsp_room),
      .link_req_offered   (link_req_offered),
      .cancel_tag_read    (cancel_tag_read),
      .cancel_tag_entry   (cancel_tag_entry),
      .cancel_pull_tag    (cancel_pull_tag),
      .link_req           (link_req),
      .link_rsp           (link_rsp),
      .fab_rsp_out        (fab_rsp_out)
  );

  sfx_out_datapath #(
      .SOCKETS(SOCKETS),
      .ENTRIES(ENTRIES)
  ) u_datapath (
      .clk                 (clk),
      .rst_n               (rst_n),
      .info_q              (info_q),
      .ctrl_q              (ctrl_q),
      .dead                (dead),
      .snoop_dead          (snoop_dead),
      .socket_id           (cfg.socket_id),
      .usable              (usable),
      .link_write_valid    (link_dat_valid),
      .link_write_entry    (link_dat_entry),
      .link_write_beat     (link_dat_q.beat),
      .link_write_data     (link_dat_q.data),
      .link_write_last     (link_dat_last),
      .link_write_grant    (line_grant),
      .wb_push_valid       (wb_push_valid),
      .wb_push_entry       (wb_match_index),
      .wb_push_beat        (fab_dat_in.data.beat),
      .wb_push_cancel      (fab_dat_in.data.op == FDAT_WB_CANCEL),
      .wb_push_data        (fab_dat_in.data.data),
      .wb_full             (wb_full),
      .wb_pop_valid        (wb_pop_valid),
      .wb_head_valid       (wb_head_valid),
      .wb_pop_entry        (wb_pop_entry),
      .wb_pop_beat         (wb_pop_beat),
      .wb_pop_cancel       (wb_pop_cancel),
      .fab_dat_done_valid  (fab_dat_done_valid),
      .fab_dat_done_entry  (fab_dat_done_entry),
      .fab_dat_done_drained(fab_dat_done_drained),
      .fab_dat_done_addr   (fab_dat_done_addr),
      .link_dat_done_valid (link_dat_done_valid),
      .link_dat_done_entry (link_dat_done_entry),
      .link_dat_done_snoop (link_dat_done_snoop),
      .fab_dat_ending      (fab_dat_ending),
      .link_dat_ending     (link_dat_ending),
      .link_hold           (link_hold),
      .tag_read            (data_tag_read),
      .tag_entry           (data_tag_entry),
      .pull_tag            (data_pull_tag),
      .snoop_dst           (snoop_dst),
      .fab_dat_out         (fab_dat_out),
      .link_dat            (link_dat)
  );

  // ---------------------------------------------------------------------------
  // SEARCH PORT
  // ---------------------------------------------------------------------------
  sfx_out_search #(
      .ENTRIES(ENTRIES)
  ) u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .info_q      (info_q),
      .ctrl_q      (ctrl_q),
      .snoop_mask  (snoop_mask),
      .snoop_addr  (snoop_addr),
      .snoop_match (snoop_match),
      .snoop_index (snoop_index),
      .pull_hit    (pull_hit),
      .end_hit     (end_hit),
      .retire_valid(retire.valid),
      .retire_entry(retire.entry),
      .take_valid  (take_valid),
      .take_entry  (take_entry),
      .take_socket (take_socket),
      .take_tag    (take_tag),
      .take_meta   (take_meta),
      .take_hand   (take_hand),
      .search      (search)
  );

  // ---------------------------------------------------------------------------
  // ERROR LOG
  // ---------------------------------------------------------------------------
  // A read drained at a fatal link error is logged when the data engine takes
  // the last beat of its poisoned line, because a drain can end many reads in
  // one cycle and the engine delivers them one at a time.
  assign err_event = {
    fab_dat_done_valid && fab_dat_done_drained,
    link_rsp_remote_error,
    link_dat_bad,
    link_rsp_bad,
    wb_push_bad,
    comp_ack_bad
  };
  assign err_code[0] = ERR_NO_ENTRY;
  assign err_code[1] = ERR_NO_ENTRY;
  assign err_code[2] = ERR_NO_ENTRY;
  assign err_code[3] = ERR_NO_ENTRY;
  assign err_code[4] = ERR_REMOTE_ERROR;
  assign err_code[5] = ERR_REMOTE_ERROR;
  assign err_addr[0] = fab_rsp_in.data.addr;
  assign err_addr[1] = fab_dat_in.data.addr;
  assign err_addr[2] = link_rsp_q.addr;
  assign err_addr[3] = info_q[link_dat_entry].addr;
  assign err_addr[4] = link_rsp_q.addr;
  assign err_addr[5] = fab_dat_done_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e].valid  <= err_event[e];
        err[e].source <= SRC_OUT_TRACKER;
        if (err_event[e]) begin
          err[e].code <= err_code[e];
          err[e].addr <= err_addr[e];
        end
      end
    end
  end

endmodule
