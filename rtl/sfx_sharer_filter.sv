// Remote-sharer filter: 16-way sets in SRAM, with pins and victim choice.
module sfx_sharer_filter
  import sfx_pkg::*;
#(
    parameter  int SETS       = FILTER_SETS,      // 2048 is the only shipped size
    localparam int SET_W      = $clog2(SETS),
    localparam int LINE_TAG_W = LINE_W - SET_W,
    localparam int ERR_EVENTS = 3                 // one per error condition
) (
    input logic clk,
    input logic rst_n,

    sfx_cfg_if.user      cfg,
    sfx_filter_if.server xs,
    sfx_filter_if.server it,

    output logic                         ready,
    output logic       [FILTER_WAYS-1:0] way_empty,
    output logic       [FILTER_WAYS-1:0] way_retain,
    output err_event_t                   err       [ERR_EVENTS]
);

  localparam int READ_PORTS = 4;
  localparam int RP_CHECK = 0;
  localparam int RP_FROM = 1;
  localparam int RP_TO = 2;
  localparam int RP_BUSY = 3;
  localparam int QUEUE_DEPTH = 2;

  if (SETS > FILTER_SETS || SETS < 2 || (SETS & (SETS - 1)) != 0) begin : g_bad_size
    $error("sfx_sharer_filter: SETS must be a power of two from 2 to FILTER_SETS");
  end

  // STORED ENTRY
  // The clients' entry carries the tag of the shipped size. With fewer sets
  // the line bits between the two set widths are kept as the low tag bits.
  typedef struct packed {
    logic [LINE_TAG_W-1:0] tag;
    logic                  valid;
    presence_t             presence;
    logic                  owner_valid;
    logic [SOCKET_W-1:0]   owner;
    logic                  nru;
  } set_entry_t;

  localparam int STORED_W = $bits(set_entry_t);
  localparam int LOW_W = LINE_TAG_W - FILTER_TAG_W;
  localparam logic [LINE_TAG_W-1:0] LOW_MASK = LINE_TAG_W'((64'd1 << LOW_W) - 1);

  // at the shipped size the stored entry is the clients' one
  if (SETS == FILTER_SETS && STORED_W != FILTER_ENTRY_W) begin : g_bad_entry
    $error("sfx_sharer_filter: stored entry differs from filter_entry_t");
  end

  function automatic set_entry_t stored(filter_entry_t entry, logic [LINE_TAG_W-1:0] line_tag);
    set_entry_t result;
    result.tag         = (LINE_TAG_W'(entry.tag) << LOW_W) | (line_tag & LOW_MASK);
    result.valid       = entry.valid;
    result.presence    = entry.presence;
    result.owner_valid = entry.owner_valid;
    result.owner       = entry.owner;
    result.nru         = entry.nru;
    return result;
  endfunction

  function automatic filter_entry_t client_entry(set_entry_t entry);
    filter_entry_t result;
    result.tag         = entry.tag[LINE_TAG_W-1-:FILTER_TAG_W];
    result.valid       = entry.valid;
    result.presence    = entry.presence;
    result.owner_valid = entry.owner_valid;
    result.owner       = entry.owner;
    result.nru         = entry.nru;
    return result;
  endfunction

  typedef enum logic [1:0] {
    ACC_LOOKUP = 2'd0,
    ACC_CHECK  = 2'd1,
    ACC_AGE    = 2'd2
  } access_e;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  logic                    ready_q;
  logic [       SET_W-1:0] sweep_q;
  logic                    sweeping;

  logic [ FILTER_WAYS-1:0] way_awake;
  logic [ FILTER_WAYS-1:0] way_entering;
  logic [ FILTER_WAYS-1:0] way_pinned;
  logic [ FILTER_WAYS-1:0] readable;

  // pin table
  logic [       PIN_W-1:0] read_pin        [READ_PORTS];
  logic                    read_valid      [READ_PORTS];
  logic [       SET_W-1:0] pinned_set;
  logic [FILTER_WAY_W-1:0] pinned_way;
  logic [  LINE_TAG_W-1:0] pinned_tag;
  logic                    pinned_occupied;
  logic                    from_stale;
  logic [ FILTER_WAYS-1:0] probe_pinned;
  logic [ FILTER_WAYS-1:0] probe_stale;

  // ---------------------------------------------------------------------------
  // RESET SWEEP
  // ---------------------------------------------------------------------------
  // The RAMs are not reset. Every row of every way is written invalid before
  // ready rises, and no request is accepted until then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      sweep_q <= '0;
    end else if (!ready_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == SET_W'(SETS - 1)) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign sweeping = rst_n && !ready_q;
  assign ready    = ready_q;

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  filter_op_e                       acc_op;
  line_addr_t                       acc_addr;
  logic          [       SET_W-1:0] acc_set;
  logic          [  LINE_TAG_W-1:0] acc_tag;
  logic          [FILTER_WAY_W-1:0] acc_way;
  logic          [       PIN_W-1:0] acc_pin;
  filter_entry_t                    acc_entry;
  logic                             acc_from_xs;
  logic                             acc_read;
  logic                             acc_write;
  logic                             move_go;
  logic          [       PIN_W-1:0] move_from;
  logic          [       PIN_W-1:0] move_to;
  line_addr_t                       move_addr;

  sfx_filter_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (ready_q),
      .xs_req_valid  (xs.req_valid),
      .xs_req_op     (xs.req_op),
      .xs_req_addr   (xs.req_addr),
      .xs_req_way    (xs.req_way),
      .xs_req_entry  (xs.req_entry),
      .xs_req_pin    (xs.req_pin),
      .xs_move_valid (xs.move_valid),
      .xs_move_addr  (xs.move_addr),
      .xs_move_pin   (xs.move_pin),
      .xs_move_pin_to(xs.move_pin_to),
      .xs_req_ready  (xs.req_ready),
      .xs_move_ready (xs.move_ready),
      .it_req_valid  (it.req_valid),
      .it_req_op     (it.req_op),
      .it_req_addr   (it.req_addr),
      .it_req_way    (it.req_way),
      .it_req_entry  (it.req_entry),
      .it_req_pin    (it.req_pin),
      .it_move_valid (it.move_valid),
      .it_move_addr  (it.move_addr),
      .it_move_pin   (it.move_pin),
      .it_move_pin_to(it.move_pin_to),
      .it_req_ready  (it.req_ready),
      .it_move_ready (it.move_ready),
      .way_pinned    (way_pinned),
      .way_awake     (way_awake),
      .acc_op        (acc_op),
      .acc_addr      (acc_addr),
      .acc_way       (acc_way),
      .acc_pin       (acc_pin),
      .acc_entry     (acc_entry),
      .acc_from_xs   (acc_from_xs),
      .acc_read      (acc_read),
      .acc_write     (acc_write),
      .move_go       (move_go),
      .move_from     (move_from),
      .move_to       (move_to),
      .move_addr     (move_addr)
  );

  assign acc_set = acc_addr[SET_W-1:0];
  assign acc_tag = acc_addr[LINE_W-1:SET_W];

  // ---------------------------------------------------------------------------
  // ISSUE STAGE
  // ---------------------------------------------------------------------------
  // An accepted read reaches the RAM one cycle later, so the RAM controls and
  // the choice between a read and a queue drain come from flops. The select
  // stage takes the RAM data directly, which keeps the answer 3 cycles after
  // acceptance.
  logic                    issue_read_q;
  access_e                 issue_kind_q;
  logic [       SET_W-1:0] issue_set_q;
  logic [  LINE_TAG_W-1:0] issue_tag_q;
  logic [       PIN_W-1:0] issue_pin_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_read_q <= 1'b0;
    end else begin
      issue_read_q <= acc_read;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_read) begin
      issue_kind_q <= (acc_op == FOP_LOOKUP) ? ACC_LOOKUP : ACC_CHECK;
      issue_set_q  <= acc_set;
      issue_tag_q  <= acc_tag;
      issue_pin_q  <= acc_pin;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE CHECK AND WRITE QUEUE
  // ---------------------------------------------------------------------------
  // An accepted write is checked against its pin in the next cycle, from flops,
  // and then queued. This keeps the pin read off the path from the client
  // ports to the RAM. The queue drains into the RAM in cycles without a read,
  // and the cycle after a write acceptance is one, so two entries never
  // overflow. Reads take queued data in their select stage.
  logic check_valid_q;
  logic [SET_W-1:0] check_set_q;
  logic [LINE_TAG_W-1:0] check_tag_q;
  logic [FILTER_WAY_W-1:0] check_way_q;
  logic [PIN_W-1:0] check_pin_q;
  set_entry_t check_entry_q;
  logic check_ok;
  logic write_go;  // checked write: release its pin, count it

  logic [QUEUE_DEPTH-1:0] queue_valid_q;
  logic [SET_W-1:0] queue_set_q[QUEUE_DEPTH];
  logic [FILTER_WAY_W-1:0] queue_way_q[QUEUE_DEPTH];
  set_entry_t queue_entry_q[QUEUE_DEPTH];
  logic drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= acc_write;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_write) begin
      check_set_q   <= acc_set;
      check_tag_q   <= acc_tag;
      check_way_q   <= acc_way;
      check_pin_q   <= acc_pin;
      check_entry_q <= stored(acc_entry, acc_tag);
    end
  end

  // a write must name the set, way and line that its slot pins
  assign read_pin[RP_CHECK] = check_pin_q;
  assign check_ok = read_valid[RP_CHECK] && pinned_set == check_set_q &&
      pinned_way == check_way_q && pinned_tag == check_tag_q &&
      (!check_entry_q.valid || check_entry_q.tag == check_tag_q);
  assign write_go = check_valid_q && check_ok;

  // entry 0 is the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      unique case ({
        write_go, drain
      })
        2'b10: begin
          queue_valid_q <= queue_valid_q[0] ? 2'b11 : 2'b01;
        end
        2'b01: begin
          queue_valid_q <= {1'b0, queue_valid_q[1]};
        end
        default: begin
          queue_valid_q <= queue_valid_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (drain) begin
      queue_set_q[0]   <= queue_set_q[1];
      queue_way_q[0]   <= queue_way_q[1];
      queue_entry_q[0] <= queue_entry_q[1];
    end
    if (write_go) begin
      if (!queue_valid_q[0] || (drain && !queue_valid_q[1])) begin
        queue_set_q[0]   <= check_set_q;
        queue_way_q[0]   <= check_way_q;
        queue_entry_q[0] <= check_entry_q;
      end else begin
        queue_set_q[1]   <= check_set_q;
        queue_way_q[1]   <= check_way_q;
        queue_entry_q[1] <= check_entry_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PIN MOVE
  // ---------------------------------------------------------------------------
  logic                move_to_busy;
  logic                move_ok;
  logic                s2_valid;
  access_e             s2_kind;
  logic    [PIN_W-1:0] s2_pin;

  assign read_pin[RP_FROM] = move_from;
  assign read_pin[RP_TO] = move_to;

  // A destination with a lookup still in flight is busy as well, and one that
  // a checked write releases in this cycle is free. A reservation
  // over a valid line may not be dropped, because the displaced line's tag
  // would become live again in that way while the line may be pinned elsewhere.
  assign move_to_busy = (read_valid[RP_TO] && !(write_go && check_pin_q == move_to)) ||
      (issue_read_q && issue_pin_q == move_to) ||
      (s2_valid && s2_kind != ACC_AGE && s2_pin == move_to);
  assign move_ok = read_valid[RP_FROM] &&
      ((move_to == PIN_RELEASE && !from_stale) ||
       (move_to < PIN_W'(PIN_SLOTS) && !move_to_busy));

  // ---------------------------------------------------------------------------
  // NRU AGING
  // ---------------------------------------------------------------------------
  logic                   age_read;
  logic                   age_write;
  logic [      SET_W-1:0] age_set_q;
  logic                   age_request;
  logic [FILTER_WAYS-1:0] sel_age_mask;
  logic [FILTER_WAYS-1:0] age_mask;  // unpinned valid ways at the aging read
  set_entry_t             age_entry_q [FILTER_WAYS];
  logic                   commit;
  logic [      SET_W-1:0] s2_set;

  // RAM priority: client read, queue drain, aging write-back, aging read
  assign drain = ready_q && queue_valid_q[0] && !issue_read_q;

  sfx_filter_aging #(
      .SETS(SETS)
  ) u_aging (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (ready_q),
      .commit     (commit),
      .age_request(age_request),
      .s2_set     (s2_set),
      .array_busy (issue_read_q),
      .acc_write  (acc_write),
      .acc_set    (acc_set),
      .queue_busy (queue_valid_q[0]),
      .age_read   (age_read),
      .age_write  (age_write),
      .age_set_q  (age_set_q)
  );

  // ---------------------------------------------------------------------------
  // ARRAY
  // ---------------------------------------------------------------------------
  // Same-set accesses never stall. A write is in the write queue from the end
  // of the cycle after its acceptance, which is before the select stage of any
  // later access, so the select stage takes queued entries over RAM data. A
  // lookup probes the pin table in its RAM cycle, which misses only the pin
  // taken by the access one cycle ahead, and that pin is forwarded into the
  // select stage.
  logic                         array_read;
  logic       [      SET_W-1:0] array_set;
  logic       [      SET_W-1:0] ram_addr;
  logic       [FILTER_WAYS-1:0] ram_en;
  logic       [FILTER_WAYS-1:0] ram_we;
  set_entry_t                   ram_wdata  [FILTER_WAYS];
  set_entry_t                   ram_rdata  [FILTER_WAYS];
  set_entry_t                   s2_entry   [FILTER_WAYS];

  assign array_read = issue_read_q || age_read;
  assign array_set  = issue_read_q ? issue_set_q : age_set_q;
  assign readable   = way_awake & ~way_entering;

  always_comb begin
    if (sweeping) begin
      ram_addr = sweep_q;
    end else if (drain) begin
      ram_addr = queue_set_q[0];
    end else begin
      ram_addr = array_set;
    end
  end

  // A write-back waits for an empty queue, so the queue head picks the data.
  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) begin
      ram_en[w] = sweeping || (array_read && readable[w]) ||
          (drain && queue_way_q[0] == FILTER_WAY_W'(w)) || (age_write && age_mask[w]);
      ram_we[w] = sweeping || drain || age_write;
      if (sweeping) begin
        ram_wdata[w] = '0;
      end else if (queue_valid_q[0]) begin
        ram_wdata[w] = queue_entry_q[0];
      end else begin
        ram_wdata[w]     = age_entry_q[w];
        ram_wdata[w].nru = 1'b0;
      end
    end
  end

  for (genvar w = 0; w < FILTER_WAYS; w++) begin : g_way
    sfx_ram_1p #(
        .DEPTH(SETS),
        .WIDTH(STORED_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[w]),
        .we   (ram_we[w]),
        .addr (ram_addr),
        .wdata(ram_wdata[w]),
        .rdata(ram_rdata[w])
    );
  end

  // ---------------------------------------------------------------------------
  // SELECT STAGE
  // ---------------------------------------------------------------------------
  logic [ LINE_TAG_W-1:0] s2_tag;
  logic [FILTER_WAYS-1:0] s2_readable;
  logic [FILTER_WAYS-1:0] s2_match;
  logic [FILTER_WAYS-1:0] s2_live;
  logic [FILTER_WAYS-1:0] s2_nru;
  logic [FILTER_WAYS-1:0] s2_pinned;
  logic [FILTER_WAYS-1:0] s2_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= array_read;
    end
  end

  always_ff @(posedge clk) begin
    if (array_read) begin
      s2_kind     <= issue_read_q ? issue_kind_q : ACC_AGE;
      s2_set      <= array_set;
      s2_tag      <= issue_tag_q;
      s2_pin      <= issue_pin_q;
      s2_readable <= readable;
      s2_pinned   <= probe_pinned;
      s2_stale    <= probe_stale;
    end
  end

  // queued writes not yet in the RAM, the younger entry last
  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) begin
      s2_entry[w] = ram_rdata[w];
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (queue_valid_q[q] && queue_set_q[q] == s2_set && queue_way_q[q] == FILTER_WAY_W'(w)) begin
          s2_entry[w] = queue_entry_q[q];
        end
      end
      s2_match[w] = s2_entry[w].tag == s2_tag;
      s2_live[w]  = s2_readable[w] && s2_entry[w].valid;
      s2_nru[w]   = s2_entry[w].nru;
    end
  end

  // The pin of the access one cycle ahead is written at the end of this
  // access's read stage, after the probe, so it is forwarded here.
  logic                    s3_commit_q;
  logic [       SET_W-1:0] s3_set_q;
  logic [FILTER_WAY_W-1:0] s3_way_q;
  logic                    s3_stale_q;
  logic                    forward;
  logic [ FILTER_WAYS-1:0] forward_way;
  logic [ FILTER_WAYS-1:0] eff_pinned;
  logic [ FILTER_WAYS-1:0] eff_stale;

  assign forward     = s3_commit_q && s3_set_q == s2_set;
  assign forward_way = forward ? (FILTER_WAYS'(1) << s3_way_q) : '0;
  assign eff_pinned  = s2_pinned | forward_way;
  assign eff_stale   = s2_stale | (s3_stale_q ? forward_way : '0);

  logic                    sel_hit;
  logic                    sel_evicting;
  logic                    sel_reserved;
  logic                    sel_all_pinned;
  logic [FILTER_WAY_W-1:0] sel_way;
  logic                    sel_victim_live;

  sfx_filter_select u_select (
      .reserve_allowed(s2_kind == ACC_LOOKUP),
      .match          (s2_match),
      .live           (s2_live),
      .nru            (s2_nru),
      .pinned         (eff_pinned),
      .stale          (eff_stale),
      .hit            (sel_hit),
      .evicting       (sel_evicting),
      .reserved       (sel_reserved),
      .all_pinned     (sel_all_pinned),
      .way            (sel_way),
      .victim_live    (sel_victim_live),
      .age_request    (age_request),
      .age_mask       (sel_age_mask)
  );

  // the aging write-back two cycles after its read
  always_ff @(posedge clk) begin
    if (s2_valid && s2_kind == ACC_AGE) begin
      age_mask <= sel_age_mask;
      for (int w = 0; w < FILTER_WAYS; w++) begin
        age_entry_q[w] <= s2_entry[w];
      end
    end
  end

  logic s2_client;
  logic s2_busy;
  logic s2_drop;

  assign read_pin[RP_BUSY] = s2_pin;

  assign s2_client = s2_valid && s2_kind != ACC_AGE;
  assign s2_busy   = read_valid[RP_BUSY] || s2_pin >= PIN_W'(PIN_SLOTS);
  assign s2_drop   = s2_client && s2_busy;
  assign commit    = s2_client && !s2_busy && (sel_hit || sel_reserved);

  // ---------------------------------------------------------------------------
  // PIN TABLE
  // ---------------------------------------------------------------------------
  logic [PIN_W-1:0] next_check_pin[2];

  assign next_check_pin[0] = xs.req_pin;
  assign next_check_pin[1] = it.req_pin;

  sfx_filter_pin_table #(
      .READ_PORTS(READ_PORTS),
      .SETS      (SETS)
  ) u_pin_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .probe_set      (array_set),
      .probe_pinned   (probe_pinned),
      .probe_stale    (probe_stale),
      .read_pin       (read_pin),
      .read_valid     (read_valid),
      .next_check_read(xs.req_valid || it.req_valid),
      .next_check_first(acc_from_xs),
      .next_check_pin (next_check_pin),
      .check_pin      (check_pin_q),
      .check_set      (pinned_set),
      .check_way      (pinned_way),
      .check_tag      (pinned_tag),
      .check_occupied (pinned_occupied),
      .commit_valid   (commit),
      .commit_pin     (s2_pin),
      .commit_set     (s2_set),
      .commit_way     (sel_way),
      .commit_tag     (s2_tag),
      .commit_occupied(sel_hit || sel_victim_live),
      .commit_stale   (sel_reserved && sel_victim_live),
      .release_valid  (write_go),
      .release_pin    (check_pin_q),
      .update_valid   (write_go),
      .update_set     (check_set_q),
      .update_way     (check_way_q),
      .update_occupied(check_entry_q.valid),
      .move_valid     (move_go && move_ok),
      .move_drop      (move_to == PIN_RELEASE),
      .move_from      (move_from),
      .move_to        (move_to),
      .move_from_stale(from_stale),
      .way_pinned     (way_pinned)
  );

  // ---------------------------------------------------------------------------
  // OCCUPANCY AND RETENTION
  // ---------------------------------------------------------------------------
  // a way with a write still on its way to the RAM stays awake
  logic [FILTER_WAYS-1:0] way_queued;

  always_comb begin
    way_queued = '0;
    if (check_valid_q) begin
      way_queued[check_way_q] = 1'b1;
    end
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (queue_valid_q[q]) begin
        way_queued[queue_way_q[q]] = 1'b1;
      end
    end
  end

  sfx_filter_occupancy #(
      .SETS(SETS)
  ) u_occupancy (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_done     (ready_q),
      .wake_delay     (cfg.filter_wake_delay),
      .write_valid    (write_go),
      .write_way      (check_way_q),
      .write_set_valid(check_entry_q.valid),
      .write_was_valid(pinned_occupied),
      .way_pinned     (way_pinned),
      .way_queued     (way_queued),
      .way_empty      (way_empty),
      .way_retain     (way_retain),
      .way_awake      (way_awake),
      .way_entering   (way_entering)
  );

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  logic rsp_valid;
  logic [PIN_W-1:0] rsp_pin;
  logic rsp_hit;
  logic rsp_reserved;
  logic rsp_all_pinned;
  logic rsp_evicting;
  logic [FILTER_WAY_W-1:0] rsp_way;
  filter_entry_t rsp_entry;
  logic rsp_victim_valid;
  line_addr_t rsp_victim_addr;
  filter_entry_t rsp_victim_entry;
  set_entry_t chosen_entry;
  filter_entry_t chosen_client_entry;

  assign chosen_entry = s2_entry[sel_way];
  assign chosen_client_entry = client_entry(chosen_entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_commit_q <= 1'b0;
    end else begin
      s3_commit_q <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_set_q   <= s2_set;
      s3_way_q   <= sel_way;
      s3_stale_q <= sel_reserved && sel_victim_live;
    end
  end

  sfx_filter_response u_response (
      .clk             (clk),
      .rst_n           (rst_n),
      .s2_valid        (s2_valid),
      .s2_answer       (s2_client && !s2_busy),
      .s2_pin          (s2_pin),
      .reserved_tag    (s2_tag[LINE_TAG_W-1-:FILTER_TAG_W]),
      .chosen_entry    (chosen_client_entry),
      .victim_line     ({chosen_entry.tag, s2_set}),
      .sel_hit         (sel_hit),
      .sel_reserved    (sel_reserved),
      .sel_all_pinned  (sel_all_pinned),
      .sel_evicting    (sel_evicting),
      .sel_way         (sel_way),
      .sel_victim_live (sel_victim_live),
      .rsp_valid       (rsp_valid),
      .rsp_pin         (rsp_pin),
      .rsp_hit         (rsp_hit),
      .rsp_reserved    (rsp_reserved),
      .rsp_all_pinned  (rsp_all_pinned),
      .rsp_evicting    (rsp_evicting),
      .rsp_way         (rsp_way),
      .rsp_entry       (rsp_entry),
      .rsp_victim_valid(rsp_victim_valid),
      .rsp_victim_addr (rsp_victim_addr),
      .rsp_victim_entry(rsp_victim_entry)
  );

  // Only this module drives the client interfaces, because a synthesis
  // frontend gives every submodule on a modport all its outputs, and two
  // submodules would then drive each output.
  always_comb begin
    xs.rsp_valid = rsp_valid;
    xs.rsp_pin = rsp_pin;
    xs.rsp_hit = rsp_hit;
    xs.rsp_reserved = rsp_reserved;
    xs.rsp_all_pinned = rsp_all_pinned;
    xs.rsp_evicting = rsp_evicting;
    xs.rsp_way = rsp_way;
    xs.rsp_entry = rsp_entry;
    xs.rsp_victim_valid = rsp_victim_valid;
    xs.rsp_victim_addr = rsp_victim_addr;
    xs.rsp_victim_entry = rsp_victim_entry;
    it.rsp_valid = rsp_valid;
    it.rsp_pin = rsp_pin;
    it.rsp_hit = rsp_hit;
    it.rsp_reserved = rsp_reserved;
    it.rsp_all_pinned = rsp_all_pinned;
    it.rsp_evicting = rsp_evicting;
    it.rsp_way = rsp_way;
    it.rsp_entry = rsp_entry;
    it.rsp_victim_valid = rsp_victim_valid;
    it.rsp_victim_addr = rsp_victim_addr;
    it.rsp_victim_entry = rsp_victim_entry;
  end

  // ---------------------------------------------------------------------------
  // PROTOCOL ERRORS
  // ---------------------------------------------------------------------------
  // Dropped requests: a lookup into a busy slot, a write that does not match
  // its pin, a move from an empty slot or into a busy one, and the release of
  // a reservation over a valid line.
  logic       [ERR_EVENTS-1:0] err_event;
  line_addr_t                  err_addr  [ERR_EVENTS];

  assign err_event   = {move_go && !move_ok, check_valid_q && !check_ok, s2_drop};
  assign err_addr[0] = {s2_tag, s2_set};
  assign err_addr[1] = {check_tag_q, check_set_q};
  assign err_addr[2] = move_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e].valid  <= err_event[e];
        err[e].code   <= ERR_NO_ENTRY;
        err[e].source <= SRC_FILTER;
        if (err_event[e]) begin
          err[e].addr <= err_addr[e];
        end
      end
    end
  end

endmodule
