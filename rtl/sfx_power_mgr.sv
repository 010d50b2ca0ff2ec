// Tracker group clock gates, filter retention flags, link wake and hold, power counters.
module sfx_power_mgr
  import sfx_pkg::*;
#(
    parameter  int SOCKETS = 2,
    localparam int LINKS   = SOCKETS - 1,
    localparam int UNITS   = 6             // unit streams into the link switch
) (
    input logic clk,
    input logic rst_n,

    sfx_cfg_if.user cfg,

    // TRACKER GROUPS
    input  logic [GROUPS-1:0] ot_group_req,  // group has work next cycle
    output logic [GROUPS-1:0] ot_group_clk,
    input  logic [GROUPS-1:0] it_group_req,
    output logic [GROUPS-1:0] it_group_clk,

    // FILTER WAYS
    input  logic [FILTER_WAYS-1:0] way_empty,
    input  logic [FILTER_WAYS-1:0] way_retain_in,
    output logic [FILTER_WAYS-1:0] way_retain,

    // LINK POWER
    input logic                   fab_req_valid,         // request registered at the fabric port
    input line_addr_t             fab_req_addr,
    input logic       [UNITS-1:0] switch_valid,          // message offered to the link switch
    input socket_t                switch_socket[UNITS],  // its destination
    input pm_state_e              link_pm      [LINKS],

    // PEER REQUESTS AND SNOOPS HELD BY THE INBOUND TRACKER
    input logic                      req_taken = 1'b0,        // REQ from a link taken
    input socket_t                   req_socket = '0,
    input logic                      snp_taken = 1'b0,        // SNP from a link taken
    input socket_t                   snp_socket = '0,
    input logic    [MAX_SOCKETS-1:0] req_credit_return = '0,
    input logic    [MAX_SOCKETS-1:0] snp_credit_return = '0,
    input logic    [MAX_SOCKETS-1:0] ack_wait = '0,           // CompAck awaited from a socket

    // OUTBOUND AND EXPORT SNOOP WAITS
    input logic [MAX_SOCKETS-1:0] home_busy = '0,   // outbound entry open toward a home
    input logic [MAX_SOCKETS-1:0] answer_owed = '0, // snoop answer owed by a holder

    output logic [LINKS-1:0] link_hold,  // entries wait on the link
    output logic [LINKS-1:0] link_wake,  // work for the link is on its way

    // COUNTERS
    output logic [31:0] sleep_cycles   [LINKS],
    output logic [31:0] standby_cycles [LINKS],
    output logic [31:0] group_on_cycles,
    output logic [31:0] cycles
);

  localparam int GROUP_COUNT_W = $clog2(2 * GROUPS + 1);

  logic [GROUPS-1:0] ot_group_enable;
  logic [GROUPS-1:0] it_group_enable;

  // GROUP ENABLES
  // The groups reset synchronously, so every gate stays open while rst_n is
  // low. CTRL.pm_enable does not touch the gates. It governs the link power
  // states only, and CTRL.group_force_on overrides the gates group by group.
  assign ot_group_enable = ot_group_req | cfg.group_force_on | {GROUPS{!rst_n}};
  assign it_group_enable = it_group_req | cfg.group_force_on | {GROUPS{!rst_n}};

  // CLOCK GATES
  // There is no scan chain in this flow, so the test enables are tied low.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    sfx_clock_gate u_ot_gate (
        .clk    (clk),
        .en     (ot_group_enable[g]),
        .test_en(1'b0),
        .gclk   (ot_group_clk[g])
    );

    sfx_clock_gate u_it_gate (
        .clk    (clk),
        .en     (it_group_enable[g]),
        .test_en(1'b0),
        .gclk   (it_group_clk[g])
    );
  end

  // RETENTION
  // The filter's flags go out unchanged whatever CTRL.pm_enable says. The
  // filter treats a flagged way as empty and wakes it before a write, so
  // masking the flag here would only keep an empty way powered.
  assign way_retain = way_retain_in;

  // ---------------------------------------------------------------------------
  // LINK WAKE AND HOLD
  // ---------------------------------------------------------------------------
  logic decode_hit;
  socket_t decode_home;
  logic [LINKS-1:0] wake_next;

  // The link exit starts at a decode of the request that the fabric port has
  // registered on arrival, beside the port's own queue write, so the fabric
  // input ports stay off the wake flops.
  sfx_addr_decode u_decode (
      .map (cfg.addr_map),
      .addr(fab_req_addr),
      .hit (decode_hit),
      .home(decode_home)
  );

  function automatic int link_of(socket_t own, socket_t dest);
    int index;
    index = int'(dest) - int'(own) - 1;
    if (index < 0) begin
      index = index + SOCKETS;
    end
    return index;
  endfunction

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      wake_next[l] = fab_req_valid && decode_hit && decode_home != cfg.socket_id &&
          link_of(cfg.socket_id, decode_home) == l;
      for (int u = 0; u < UNITS; u++) begin
        if (switch_valid[u] && link_of(cfg.socket_id, switch_socket[u]) == l) begin
          wake_next[l] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_wake <= '0;
    end else begin
      link_wake <= wake_next;
    end
  end

  // A link is held while the inbound tracker keeps a peer's request or
  // snoop whose credit it has not yet returned (counted here by link), while
  // the CompAck table waits for a requester's CompAck, while an outbound
  // entry is open toward the socket behind the link and while a snoop or
  // eviction entry waits for an answer from that socket. Credits do not
  // cover the last three, because they can wait after the credits have gone
  // back. An entry that only waits raises no group clock request, so all of
  // them are kept in the one-link build as well.
  localparam int HELD_W = 8;

  logic [HELD_W-1:0] held[LINKS];  // peer's REQ and SNP messages not yet returned
  logic [LINKS-1:0] held_gain_req;
  logic [LINKS-1:0] held_gain_snp;
  logic [LINKS-1:0] held_drop_req;
  logic [LINKS-1:0] held_drop_snp;
  logic [LINKS-1:0] ack_wait_link;
  logic [LINKS-1:0] home_busy_link;
  logic [LINKS-1:0] answer_owed_link;
  logic entries_active;

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      held_gain_req[l] = req_taken && link_of(cfg.socket_id, req_socket) == l;
      held_gain_snp[l] = snp_taken && link_of(cfg.socket_id, snp_socket) == l;
      held_drop_req[l] = 1'b0;
      held_drop_snp[l] = 1'b0;
      ack_wait_link[l] = 1'b0;
      home_busy_link[l] = 1'b0;
      answer_owed_link[l] = 1'b0;
      for (int s = 0; s < SOCKETS; s++) begin
        if (socket_t'(s) != cfg.socket_id && link_of(cfg.socket_id, socket_t'(s)) == l) begin
          held_drop_req[l] = req_credit_return[s];
          held_drop_snp[l] = snp_credit_return[s];
          ack_wait_link[l] = ack_wait[s];
          home_busy_link[l] = home_busy[s];
          answer_owed_link[l] = answer_owed[s];
        end
      end
    end
  end

  // With one link every tracker event concerns it, so the group clock
  // requests hold it too.
  assign entries_active = LINKS == 1 && (ot_group_req != '0 || it_group_req != '0);

  // A REQ and a SNP of one socket can be taken in the same cycle, and their
  // credits can return in the same cycle, so each is counted on its own.
  // Counting the pair once on the way in would wrap the count below zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_hold <= '0;
      for (int l = 0; l < LINKS; l++) begin
        held[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        held[l] <= held[l] + HELD_W'(held_gain_req[l]) + HELD_W'(held_gain_snp[l]) -
            HELD_W'(held_drop_req[l]) - HELD_W'(held_drop_snp[l]);
        link_hold[l] <= held[l] != '0 || held_gain_req[l] || held_gain_snp[l] ||
            ack_wait_link[l] || home_busy_link[l] || answer_owed_link[l] || entries_active;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [GROUP_COUNT_W-1:0] group_count;
  logic [GROUP_COUNT_W-1:0] group_count_q;

  always_comb begin
    group_count = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_count = group_count + GROUP_COUNT_W'(ot_group_enable[g]) +
          GROUP_COUNT_W'(it_group_enable[g]);
    end
  end

  // The counters wrap at 2^32. The group count is registered once before the
  // add, so GROUP_ON trails the enables by one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_q   <= '0;
      group_on_cycles <= '0;
      cycles          <= '0;
      for (int l = 0; l < LINKS; l++) begin
        sleep_cycles[l]   <= '0;
        standby_cycles[l] <= '0;
      end
    end else begin
      group_count_q   <= group_count;
      group_on_cycles <= group_on_cycles + 32'(group_count_q);
      cycles          <= cycles + 32'd1;
      for (int l = 0; l < LINKS; l++) begin
        if (link_pm[l] == PM_SLEEP) begin
          sleep_cycles[l] <= sleep_cycles[l] + 32'd1;
        end
        if (link_pm[l] == PM_STANDBY) begin
          standby_cycles[l] <= standby_cycles[l] + 32'd1;
        end
      end
    end
  end

endmodule
