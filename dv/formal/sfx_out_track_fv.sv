// Outbound tracker in a free environment on two lines, for formal proofs of the CAM and wake lists.
module sfx_out_track_fv
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    // requesters
    input logic        [REQUESTERS-1:0] req_valid,
    input fab_req_op_e                  req_op   [REQUESTERS],
    input logic        [REQUESTERS-1:0] req_line,               // one of two lines
    input tag_t                         req_txn  [REQUESTERS],
    input socket_t                      req_home [REQUESTERS],

    // fabric and link inputs
    input logic            fab_rsp_valid,
    input fab_rsp_t        fab_rsp,
    input logic            fab_dat_valid,
    input fab_dat_t        fab_dat,
    input logic            link_rsp_valid,
    input link_msg_t       link_rsp,
    input logic            link_dat_valid,
    input link_dat_t       link_dat,
    input logic      [4:0] out_ready,       // fab_rsp, fab_dat, link_req, link_rsp, link_dat

    // crossing snoops
    input logic          search_valid,
    input logic          search_line,
    input logic          search_take,
    input socket_t       search_socket,
    input tag_t          search_tag,
    input logic    [1:0] search_meta,

    // configuration
    input socket_t        socket_id,
    input logic    [15:0] rotate_quantum,
    input logic           isolated,
    input logic           link_usable,

    // entries watched by the properties
    input out_index_t first_entry,
    input out_index_t second_entry
);

  localparam int SOCKETS = 2;

  // ---------------------------------------------------------------------------
  // RESET AND CONFIGURATION
  // ---------------------------------------------------------------------------
  logic first_cycle = 1'b1;
  socket_t socket_id_q;
  logic [15:0] rotate_quantum_q;
  logic isolated_q;
  logic link_usable_q;
  out_index_t first_q;
  out_index_t second_q;

  always_ff @(posedge clk) begin
    first_cycle      <= 1'b0;
    socket_id_q      <= socket_id;
    rotate_quantum_q <= rotate_quantum;
    isolated_q       <= isolated;
    link_usable_q    <= link_usable;
    first_q          <= first_entry;
    second_q         <= second_entry;
  end

  // The configuration holds still after reset and a link, once lost, stays
  // lost until the next reset.
  always_comb begin
    assume (rst_n == !first_cycle);
    assume (first_entry != second_entry);
    assume (int'(first_entry) < ENTRIES && int'(second_entry) < ENTRIES);
    if (!first_cycle) begin
      assume (socket_id == socket_id_q);
      assume (rotate_quantum == rotate_quantum_q);
      assume (isolated == isolated_q);
      assume (first_entry == first_q);
      assume (second_entry == second_q);
      assume (!link_usable || link_usable_q || !rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKER
  // ---------------------------------------------------------------------------
  sfx_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_req_arb_if arb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fab_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) fab_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fab_rsp_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) fab_dat_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) link_req_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) link_rsp_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) link_dat_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) link_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) link_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_search_if search (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_comb begin
    cfg.socket_id         = socket_id;
    cfg.addr_map          = '{default: '0};
    cfg.rotate_quantum    = rotate_quantum;
    cfg.replay_limit      = 8'd8;
    cfg.bi_pack_timeout   = 8'd16;
    cfg.filter_wake_delay = 8'd8;
    cfg.standby_idle      = 16'd64;
    cfg.sleep_idle        = 16'd1024;
    cfg.pm_enable         = 1'b0;
    cfg.group_force_on    = '0;
    cfg.isolated          = isolated;
  end

  always_comb begin
    arb.valid = req_valid;
    for (int r = 0; r < REQUESTERS; r++) begin
      arb.req[r]            = '0;
      arb.req[r].op         = req_op[r];
      arb.req[r].addr       = LINE_W'(req_line[r]);
      arb.req[r].src        = node_t'(r);
      arb.req[r].txn        = req_txn[r];
      arb.req[r].self_snoop = 1'b0;
      arb.home[r]           = req_home[r];
    end
  end

  assign fab_rsp_in.valid   = fab_rsp_valid;
  assign fab_rsp_in.data    = fab_rsp;
  assign fab_dat_in.valid   = fab_dat_valid;
  assign fab_dat_in.data    = fab_dat;
  assign link_rsp_in.valid  = link_rsp_valid;
  assign link_rsp_in.data   = link_rsp;
  assign link_dat_in.valid  = link_dat_valid;
  assign link_dat_in.data   = link_dat;
  assign fab_rsp_out.ready  = out_ready[0];
  assign fab_dat_out.ready  = out_ready[1];
  assign link_req_out.ready = out_ready[2];
  assign link_rsp_out.ready = out_ready[3];
  assign link_dat_out.ready = out_ready[4];

  assign search.req_valid  = search_valid;
  assign search.req_addr   = LINE_W'(search_line);
  assign search.req_take   = search_take;
  assign search.req_hand   = HAND_AT_ONCE;
  assign search.req_socket = search_socket;
  assign search.req_tag    = search_tag;
  assign search.req_meta   = search_meta;

  // The clock gates are held open. An entry that changes always has its
  // group's clock requested, so an open gate adds no behaviour.
  /* verilator lint_off PINCONNECTEMPTY */
  sfx_out_tracker #(
      .SOCKETS(SOCKETS),
      .ENTRIES(ENTRIES)
  ) u_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.user),
      .link_usable(link_usable),
      .group_req  (),
      .group_clk  ({GROUPS{clk}}),
      .arb        (arb.arbiter),
      .fab_rsp_in (fab_rsp_in.dst),
      .fab_dat_in (fab_dat_in.dst),
      .fab_rsp_out(fab_rsp_out.src),
      .fab_dat_out(fab_dat_out.src),
      .link_req   (link_req_out.src),
      .link_rsp   (link_rsp_out.src),
      .link_dat   (link_dat_out.src),
      .link_rsp_in(link_rsp_in.dst),
      .link_dat_in(link_dat_in.dst),
      .search     (search.responder),
      .home_busy  (),
      .err        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // ENTRY VIEW
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] active;
  logic [ENTRIES-1:0] parked;
  logic [ENTRIES-1:0] points_at_first;  // entries whose next is the first entry
  logic [ENTRIES-1:0] owns_first_line;  // active entries on the first entry's line
  out_retire_t retire;
  out_alloc_t alloc;

  assign retire = u_tracker.retire;
  assign alloc  = u_tracker.alloc;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      active[e] = u_tracker.entry_active[e];
      parked[e] = u_tracker.ctrl_q[e].state == OS_PARKED;
      points_at_first[e] = u_tracker.ctrl_q[e].state != OS_FREE &&
          u_tracker.ctrl_q[e].next_valid && u_tracker.ctrl_q[e].next == first_entry;
      owns_first_line[e] = active[e] &&
          u_tracker.info_q[e].addr == u_tracker.info_q[first_entry].addr;
    end
  end

  // ---------------------------------------------------------------------------
  // WAKE MONITORS
  // ---------------------------------------------------------------------------
  logic first_was_parked;
  logic second_was_parked;
  logic handed_first;  // the last retirement handed the line to the first entry
  logic first_ahead;  // both parked on one line, the first entry arrived earlier

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_was_parked  <= 1'b0;
      second_was_parked <= 1'b0;
      handed_first      <= 1'b0;
      first_ahead       <= 1'b0;
    end else begin
      first_was_parked  <= parked[first_entry];
      second_was_parked <= parked[second_entry];
      handed_first      <= retire.valid && retire.next_valid && retire.next == first_entry;
      if (!parked[first_entry] || !parked[second_entry]) begin
        first_ahead <= 1'b0;
      end
      if (alloc.valid && alloc.park && alloc.entry == second_entry && parked[first_entry] &&
          u_tracker.info_q[first_entry].addr == alloc.info.addr) begin
        first_ahead <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      a_one_owner :
      assert (!(active[first_entry] && active[second_entry] &&
                u_tracker.info_q[first_entry].addr == u_tracker.info_q[second_entry].addr));
      if (parked[first_entry]) begin
        a_owner_active : assert (owns_first_line != '0);
        a_one_predecessor :
        assert (points_at_first != '0 && (points_at_first & (points_at_first - 1'b1)) == '0);
      end
      if (points_at_first[second_entry]) begin
        a_predecessor_line :
        assert (parked[first_entry] &&
                u_tracker.info_q[second_entry].addr == u_tracker.info_q[first_entry].addr);
      end
      if (retire.valid && retire.next_valid) begin
        a_handover_parked : assert (parked[retire.next]);
      end
      if (first_was_parked && !parked[first_entry]) begin
        a_woken_by_handover : assert (handed_first);
      end
      if (first_ahead && first_was_parked && second_was_parked) begin
        a_arrival_order : assert (parked[second_entry] || !parked[first_entry]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_park : cover (alloc.valid && alloc.park);
      c_handover : cover (retire.valid && retire.next_valid);
      c_two_waiters : cover (first_ahead);
      c_order : cover (first_ahead && !parked[first_entry] && parked[second_entry]);
    end
  end

endmodule
