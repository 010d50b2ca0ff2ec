// Bridge core shared by the duo and quad builds.
module sfx_bridge
  import sfx_pkg::*;
#(
    parameter  int SOCKETS              = 2,
    // Entry and set counts. The defaults are the only shipped sizes; smaller
    // ones serve proofs and reduced layout runs.
    parameter  int OUTBOUND_ENTRIES     = OUT_ENTRIES,
    parameter  int INBOUND_ENTRIES      = IN_ENTRIES,
    parameter  int COMPACK_SLOTS        = ACK_ENTRIES,
    parameter  int REMOTE_SNOOP_ENTRIES = RSNP_ENTRIES,
    parameter  int FOREIGN_ENTRIES      = XSNP_ENTRIES,
    parameter  int EVICTION_ENTRIES     = EVICT_ENTRIES,
    parameter  int FILTER_SET_COUNT     = FILTER_SETS,
    localparam int LINKS                = SOCKETS - 1
) (
    input logic clk,
    input logic rst_n,
    input logic rst_platform,  // sampled in reset: 1 platform reset, 0 bridge alone
    input socket_t socket_id,

    // FABRIC INGRESS
    input  logic                      fab_req_in_valid,
    input  fab_req_t                  fab_req_in,
    output logic     [REQUESTERS-1:0] fab_req_in_credit,
    input  logic                      fab_snp_in_valid,
    input  fab_snp_t                  fab_snp_in,
    output logic                      fab_snp_in_credit,
    input  logic                      fab_rsp_in_valid,
    input  fab_rsp_t                  fab_rsp_in,
    output logic                      fab_rsp_in_credit,
    input  logic                      fab_dat_in_valid,
    input  fab_dat_t                  fab_dat_in,
    output logic                      fab_dat_in_credit,

    // FABRIC EGRESS
    output logic     fab_req_out_valid,
    output fab_req_t fab_req_out,
    input  logic     fab_req_out_credit,
    input  logic     fab_wb_out_credit,
    output logic     fab_snp_out_valid,
    output fab_snp_t fab_snp_out,
    input  logic     fab_snp_out_credit,
    output logic     fab_rsp_out_valid,
    output fab_rsp_t fab_rsp_out,
    input  logic     fab_rsp_out_credit,
    output logic     fab_dat_out_valid,
    output fab_dat_t fab_dat_out,
    input  logic     fab_dat_out_credit,

    // PHY, ONE FLIT A CYCLE PER LINK
    output logic      [LINKS-1:0] phy_tx_valid,
    output flit_t                 phy_tx_flit [LINKS],
    input  logic      [LINKS-1:0] phy_rx_valid,
    input  flit_t                 phy_rx_flit [LINKS],
    input  logic      [LINKS-1:0] phy_link_up,
    output pm_state_e             phy_pm_req  [LINKS],
    input  logic      [LINKS-1:0] phy_pm_ack,
    input  logic      [LINKS-1:0] phy_wake,

    // APB
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic irq,
    output logic [FILTER_WAYS-1:0] filter_way_retain
);

  // Above two sockets a flit crosses the PHY as two beats.
  localparam int SLOT_CYCLES = (SOCKETS > 2) ? 2 : 1;

  // ---------------------------------------------------------------------------
  // INTERFACES
  // ---------------------------------------------------------------------------
  sfx_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_req_arb_if arb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // fabric port to units
  sfx_stream_if #(
      .T(fab_snp_t)
  ) fp_xs_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fp_ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fp_it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fp_xs_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) fp_ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) fp_it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // units to fabric port
  sfx_stream_if #(
      .T(fab_req_t)
  ) it_fp_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_req_t)
  ) xs_fp_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_snp_t)
  ) it_fp_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) ot_fp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) it_fp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) xs_fp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) ot_fp_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) it_fp_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) xs_fp_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // units to link switch
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_ls_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) xs_ls_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_ls_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_ls_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ot_ls_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) it_ls_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // link switch to units; RSP and DAT are always accepted
  sfx_stream_if #(
      .T(link_msg_t)
  ) ls_it_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ls_it_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ls_ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ls_it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ls_xs_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ls_ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ls_it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ls_xs_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // unit to unit
  sfx_search_if ot_search (
      .clk  (clk),
      .rst_n(rst_n)
  );  // remote snoop entries into outbound
  sfx_search_if xs_search (
      .clk  (clk),
      .rst_n(rst_n)
  );  // inbound into export snoops and evictions
  sfx_stream_if #(
      .T(self_snoop_done_t)
  ) xs_it_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(self_snoop_data_t)
  ) it_xs_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_filter_if filter_xs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_filter_if filter_it (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // SHARED STATUS
  // ---------------------------------------------------------------------------
  logic [LINKS-1:0] link_fatal;  // drained, only a reset clears it
  logic [LINKS-1:0] link_usable;  // up, not fatal, not isolated
  logic filter_ready;  // reset sweep finished
  logic [MAX_SOCKETS-1:0] req_credit_return;  // inbound entry freed, by source socket
  logic [MAX_SOCKETS-1:0] snp_credit_return;  // remote snoop entry freed, by source socket
  logic [MAX_SOCKETS-1:0] ack_wait;  // CompAck table waits, by requester socket
  logic [MAX_SOCKETS-1:0] ot_home_busy;  // outbound entries open, by home socket
  logic [MAX_SOCKETS-1:0] xs_answer_owed;  // snoop answers owed, by holder socket

  logic [GROUPS-1:0] ot_group_req;
  logic [GROUPS-1:0] ot_group_clk;
  logic [GROUPS-1:0] it_group_req;
  logic [GROUPS-1:0] it_group_clk;
  logic [FILTER_WAYS-1:0] filter_way_empty;
  logic [FILTER_WAYS-1:0] filter_way_retain_int;

  // error events, one element per event a unit can report in a cycle
  localparam int FP_ERR_EVENTS = 2;  // request decode, dropped data beat
  localparam int OT_ERR_EVENTS = 6;
  localparam int IT_ERR_EVENTS = 6;
  localparam int XS_ERR_EVENTS = 5;
  localparam int FILTER_ERR_EVENTS = 3;
  localparam int LINK_ERR_EVENTS = 3;
  err_event_t err_fp[FP_ERR_EVENTS];
  err_event_t err_ot[OT_ERR_EVENTS];
  err_event_t err_it[IT_ERR_EVENTS];
  err_event_t err_xs[XS_ERR_EVENTS];
  err_event_t err_filter[FILTER_ERR_EVENTS];
  err_event_t err_link[LINKS*LINK_ERR_EVENTS];

  // link counter strobes
  logic [LINKS-1:0] link_data_first;  // data flit sent for the first time
  logic [LINKS-1:0] link_slot;  // flit slot while up and active
  logic [LINKS-1:0] link_replayed;  // flit resent

  // link switch to link pairs, one element per link
  logic [LINKS-1:0] lk_tx_req_valid;
  link_msg_t lk_tx_req[LINKS];
  logic [LINKS-1:0] lk_tx_req_ready;
  logic [LINKS-1:0] lk_tx_snp_valid;
  link_msg_t lk_tx_snp[LINKS];
  logic [LINKS-1:0] lk_tx_snp_ready;
  logic [LINKS-1:0] lk_tx_rsp_valid;
  link_msg_t lk_tx_rsp[LINKS];
  logic [LINKS-1:0] lk_tx_rsp_ready;
  logic [LINKS-1:0] lk_tx_dat_valid;
  link_dat_t lk_tx_dat[LINKS];
  logic [LINKS-1:0] lk_tx_dat_ready;
  logic [LINKS-1:0] lk_rx_req_valid;
  link_msg_t lk_rx_req[LINKS];
  logic [LINKS-1:0] lk_rx_req_ready;
  logic [LINKS-1:0] lk_rx_snp_valid;
  link_msg_t lk_rx_snp[LINKS];
  logic [LINKS-1:0] lk_rx_snp_ready;
  logic [LINKS-1:0] lk_rx_rsp_valid;
  link_msg_t lk_rx_rsp[LINKS];
  logic [LINKS-1:0] lk_rx_rsp_ready;
  logic [LINKS-1:0] lk_rx_dat_valid;
  link_dat_t lk_rx_dat[LINKS];
  logic [LINKS-1:0] lk_rx_dat_ready;
  logic [LINKS-1:0] lk_req_credit_return;
  logic [LINKS-1:0] lk_snp_credit_return;
  logic [LINKS-1:0] lk_busy;  // entries, credits or replay flits outstanding

  // link power
  localparam int PM_UNITS = 6;  // unit streams into the link switch
  logic [PM_UNITS-1:0] pm_switch_valid;
  logic pm_req_taken;  // peer request into the inbound tracker
  logic pm_snp_taken;  // peer snoop into the inbound tracker
  socket_t pm_switch_socket[PM_UNITS];  // destination of each offered message
  logic [LINKS-1:0] pm_link_hold;
  logic [LINKS-1:0] pm_link_wake;
  logic pm_req_valid;  // request registered at the fabric port
  line_addr_t pm_req_addr;
  pm_state_e pm_link_state[LINKS];
  logic [31:0] pm_sleep_cycles[LINKS];
  logic [31:0] pm_standby_cycles[LINKS];
  logic [31:0] pm_group_on_cycles;
  logic [31:0] pm_cycles;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  sfx_cfg #(
      .SOCKETS      (SOCKETS),
      .FP_EVENTS    (FP_ERR_EVENTS),
      .OT_EVENTS    (OT_ERR_EVENTS),
      .IT_EVENTS    (IT_ERR_EVENTS),
      .XS_EVENTS    (XS_ERR_EVENTS),
      .FILTER_EVENTS(FILTER_ERR_EVENTS),
      .LINK_EVENTS  (LINK_ERR_EVENTS)
  ) u_cfg (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_platform       (rst_platform),
      .socket_id          (socket_id),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .cfg                (cfg.cfg),
      .filter_ready       (filter_ready),
      .link_up            (phy_link_up),
      .link_fatal         (link_fatal),
      .link_data_first    (link_data_first),
      .link_slot          (link_slot),
      .link_replayed      (link_replayed),
      .link_pm            (pm_link_state),
      .link_sleep_cycles  (pm_sleep_cycles),
      .link_standby_cycles(pm_standby_cycles),
      .group_on_cycles    (pm_group_on_cycles),
      .cycles             (pm_cycles),
      .err_fp             (err_fp),
      .err_ot             (err_ot),
      .err_it             (err_it),
      .err_xs             (err_xs),
      .err_filter         (err_filter),
      .err_link           (err_link),
      .irq                (irq)
  );

  // ---------------------------------------------------------------------------
  // FABRIC PORT
  // ---------------------------------------------------------------------------
  sfx_fabric_port u_fabric_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg.user),
      .fab_req_in_valid  (fab_req_in_valid),
      .fab_req_in        (fab_req_in),
      .fab_req_in_credit (fab_req_in_credit),
      .fab_snp_in_valid  (fab_snp_in_valid),
      .fab_snp_in        (fab_snp_in),
      .fab_snp_in_credit (fab_snp_in_credit),
      .fab_rsp_in_valid  (fab_rsp_in_valid),
      .fab_rsp_in        (fab_rsp_in),
      .fab_rsp_in_credit (fab_rsp_in_credit),
      .fab_dat_in_valid  (fab_dat_in_valid),
      .fab_dat_in        (fab_dat_in),
      .fab_dat_in_credit (fab_dat_in_credit),
      .fab_req_out_valid (fab_req_out_valid),
      .fab_req_out       (fab_req_out),
      .fab_req_out_credit(fab_req_out_credit),
      .fab_wb_out_credit (fab_wb_out_credit),
      .fab_snp_out_valid (fab_snp_out_valid),
      .fab_snp_out       (fab_snp_out),
      .fab_snp_out_credit(fab_snp_out_credit),
      .fab_rsp_out_valid (fab_rsp_out_valid),
      .fab_rsp_out       (fab_rsp_out),
      .fab_rsp_out_credit(fab_rsp_out_credit),
      .fab_dat_out_valid (fab_dat_out_valid),
      .fab_dat_out       (fab_dat_out),
      .fab_dat_out_credit(fab_dat_out_credit),
      .arb               (arb.port),
      .xs_snp            (fp_xs_snp.src),
      .ot_rsp            (fp_ot_rsp.src),
      .it_rsp            (fp_it_rsp.src),
      .xs_rsp            (fp_xs_rsp.src),
      .ot_dat            (fp_ot_dat.src),
      .it_dat            (fp_it_dat.src),
      .it_req            (it_fp_req.dst),
      .xs_req            (xs_fp_req.dst),
      .it_snp            (it_fp_snp.dst),
      .ot_rsp_out        (ot_fp_rsp.dst),
      .it_rsp_out        (it_fp_rsp.dst),
      .xs_rsp_out        (xs_fp_rsp.dst),
      .ot_dat_out        (ot_fp_dat.dst),
      .it_dat_out        (it_fp_dat.dst),
      .xs_dat_out        (xs_fp_dat.dst),
      .req_arrival_valid (pm_req_valid),
      .req_arrival_addr  (pm_req_addr),
      .err               (err_fp)
  );

  // ---------------------------------------------------------------------------
  // OUTBOUND TRACKER
  // ---------------------------------------------------------------------------
  sfx_out_tracker #(
      .SOCKETS(SOCKETS),
      .ENTRIES(OUTBOUND_ENTRIES)
  ) u_out_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.user),
      .link_usable(link_usable),
      .group_req  (ot_group_req),
      .group_clk  (ot_group_clk),
      .arb        (arb.arbiter),
      .fab_rsp_in (fp_ot_rsp.dst),
      .fab_dat_in (fp_ot_dat.dst),
      .fab_rsp_out(ot_fp_rsp.src),
      .fab_dat_out(ot_fp_dat.src),
      .link_req   (ot_ls_req.src),
      .link_rsp   (ot_ls_rsp.src),
      .link_dat   (ot_ls_dat.src),
      .link_rsp_in(ls_ot_rsp.dst),
      .link_dat_in(ls_ot_dat.dst),
      .search     (ot_search.responder),
      .home_busy  (ot_home_busy),
      .err        (err_ot)
  );

  // ---------------------------------------------------------------------------
  // INBOUND TRACKER
  // ---------------------------------------------------------------------------
  sfx_in_tracker #(
      .SOCKETS      (SOCKETS),
      .ENTRIES      (INBOUND_ENTRIES),
      .ACK_SLOTS    (COMPACK_SLOTS),
      .SNOOP_ENTRIES(REMOTE_SNOOP_ENTRIES)
  ) u_in_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg.user),
      .link_usable      (link_usable),
      .filter_ready     (filter_ready),
      .group_req        (it_group_req),
      .group_clk        (it_group_clk),
      .link_req_in      (ls_it_req.dst),
      .link_snp_in      (ls_it_snp.dst),
      .link_rsp_in      (ls_it_rsp.dst),
      .link_dat_in      (ls_it_dat.dst),
      .link_rsp         (it_ls_rsp.src),
      .link_dat         (it_ls_dat.src),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .ack_wait         (ack_wait),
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

  // ---------------------------------------------------------------------------
  // EXPORT SNOOP ENGINE
  // ---------------------------------------------------------------------------
  sfx_export_snoop #(
      .SOCKETS         (SOCKETS),
      .FOREIGN_ENTRIES (FOREIGN_ENTRIES),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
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
  // SHARER FILTER
  // ---------------------------------------------------------------------------
  sfx_sharer_filter #(
      .SETS(FILTER_SET_COUNT)
  ) u_sharer_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .xs        (filter_xs.server),
      .it        (filter_it.server),
      .ready     (filter_ready),
      .way_empty (filter_way_empty),
      .way_retain(filter_way_retain_int),
      .err       (err_filter)
  );

  // ---------------------------------------------------------------------------
  // LINK SWITCH AND LINKS
  // ---------------------------------------------------------------------------
  sfx_link_switch #(
      .SOCKETS(SOCKETS)
  ) u_link_switch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .socket_id             (cfg.socket_id),
      .ot_req                (ot_ls_req.dst),
      .xs_snp                (xs_ls_snp.dst),
      .ot_rsp                (ot_ls_rsp.dst),
      .it_rsp                (it_ls_rsp.dst),
      .ot_dat                (ot_ls_dat.dst),
      .it_dat                (it_ls_dat.dst),
      .it_req_in             (ls_it_req.src),
      .it_snp_in             (ls_it_snp.src),
      .ot_rsp_in             (ls_ot_rsp.src),
      .it_rsp_in             (ls_it_rsp.src),
      .xs_rsp_in             (ls_xs_rsp.src),
      .ot_dat_in             (ls_ot_dat.src),
      .it_dat_in             (ls_it_dat.src),
      .xs_dat_in             (ls_xs_dat.src),
      .req_credit_return     (req_credit_return),
      .snp_credit_return     (snp_credit_return),
      .tx_req_valid          (lk_tx_req_valid),
      .tx_req                (lk_tx_req),
      .tx_req_ready          (lk_tx_req_ready),
      .tx_snp_valid          (lk_tx_snp_valid),
      .tx_snp                (lk_tx_snp),
      .tx_snp_ready          (lk_tx_snp_ready),
      .tx_rsp_valid          (lk_tx_rsp_valid),
      .tx_rsp                (lk_tx_rsp),
      .tx_rsp_ready          (lk_tx_rsp_ready),
      .tx_dat_valid          (lk_tx_dat_valid),
      .tx_dat                (lk_tx_dat),
      .tx_dat_ready          (lk_tx_dat_ready),
      .rx_req_valid          (lk_rx_req_valid),
      .rx_req                (lk_rx_req),
      .rx_req_ready          (lk_rx_req_ready),
      .rx_snp_valid          (lk_rx_snp_valid),
      .rx_snp                (lk_rx_snp),
      .rx_snp_ready          (lk_rx_snp_ready),
      .rx_rsp_valid          (lk_rx_rsp_valid),
      .rx_rsp                (lk_rx_rsp),
      .rx_rsp_ready          (lk_rx_rsp_ready),
      .rx_dat_valid          (lk_rx_dat_valid),
      .rx_dat                (lk_rx_dat),
      .rx_dat_ready          (lk_rx_dat_ready),
      .link_req_credit_return(lk_req_credit_return),
      .link_snp_credit_return(lk_snp_credit_return)
  );

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    err_event_t err[LINK_ERR_EVENTS];

    sfx_link #(
        .LINK       (l),
        .SOCKETS    (SOCKETS),
        .SLOT_CYCLES(SLOT_CYCLES),
        .RX_HOLD    (LINKS > 1)
    ) u_link (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg              (cfg.user),
        .filter_ready     (filter_ready),
        .tx_req_valid     (lk_tx_req_valid[l]),
        .tx_req           (lk_tx_req[l]),
        .tx_req_ready     (lk_tx_req_ready[l]),
        .tx_snp_valid     (lk_tx_snp_valid[l]),
        .tx_snp           (lk_tx_snp[l]),
        .tx_snp_ready     (lk_tx_snp_ready[l]),
        .tx_rsp_valid     (lk_tx_rsp_valid[l]),
        .tx_rsp           (lk_tx_rsp[l]),
        .tx_rsp_ready     (lk_tx_rsp_ready[l]),
        .tx_dat_valid     (lk_tx_dat_valid[l]),
        .tx_dat           (lk_tx_dat[l]),
        .tx_dat_ready     (lk_tx_dat_ready[l]),
        .rx_req_valid     (lk_rx_req_valid[l]),
        .rx_req           (lk_rx_req[l]),
        .rx_req_ready     (lk_rx_req_ready[l]),
        .rx_snp_valid     (lk_rx_snp_valid[l]),
        .rx_snp           (lk_rx_snp[l]),
        .rx_snp_ready     (lk_rx_snp_ready[l]),
        .rx_rsp_valid     (lk_rx_rsp_valid[l]),
        .rx_rsp           (lk_rx_rsp[l]),
        .rx_rsp_ready     (lk_rx_rsp_ready[l]),
        .rx_dat_valid     (lk_rx_dat_valid[l]),
        .rx_dat           (lk_rx_dat[l]),
        .rx_dat_ready     (lk_rx_dat_ready[l]),
        .req_credit_return(lk_req_credit_return[l]),
        .snp_credit_return(lk_snp_credit_return[l]),
        .pm_hold          (pm_link_hold[l]),
        .pm_wake          (pm_link_wake[l]),
        .pm_state         (pm_link_state[l]),
        .phy_tx_valid     (phy_tx_valid[l]),
        .phy_tx_flit      (phy_tx_flit[l]),
        .phy_rx_valid     (phy_rx_valid[l]),
        .phy_rx_flit      (phy_rx_flit[l]),
        .phy_link_up      (phy_link_up[l]),
        .phy_pm_req       (phy_pm_req[l]),
        .phy_pm_ack       (phy_pm_ack[l]),
        .phy_wake         (phy_wake[l]),
        .count_slot       (link_slot[l]),
        .count_data_first (link_data_first[l]),
        .count_replayed   (link_replayed[l]),
        .fatal            (link_fatal[l]),
        .busy             (lk_busy[l]),
        .err              (err)
    );

    for (genvar e = 0; e < LINK_ERR_EVENTS; e++) begin : g_err
      assign err_link[l*LINK_ERR_EVENTS+e] = err[e];
    end
  end

  assign link_usable = phy_link_up & ~link_fatal & {LINKS{~cfg.isolated}};

  // ---------------------------------------------------------------------------
  // POWER MANAGER
  // ---------------------------------------------------------------------------
  assign pm_switch_valid = {
    it_ls_dat.valid,
    ot_ls_dat.valid,
    it_ls_rsp.valid,
    ot_ls_rsp.valid,
    xs_ls_snp.valid,
    ot_ls_req.valid
  };
  assign pm_req_taken = ls_it_req.valid && ls_it_req.ready;
  assign pm_snp_taken = ls_it_snp.valid && ls_it_snp.ready;
  assign pm_switch_socket[0] = ot_ls_req.data.socket;
  assign pm_switch_socket[1] = xs_ls_snp.data.socket;
  assign pm_switch_socket[2] = ot_ls_rsp.data.socket;
  assign pm_switch_socket[3] = it_ls_rsp.data.socket;
  assign pm_switch_socket[4] = ot_ls_dat.data.socket;
  assign pm_switch_socket[5] = it_ls_dat.data.socket;

  sfx_power_mgr #(
      .SOCKETS(SOCKETS)
  ) u_power_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg.user),
      .ot_group_req     (ot_group_req),
      .ot_group_clk     (ot_group_clk),
      .it_group_req     (it_group_req),
      .it_group_clk     (it_group_clk),
      .way_empty        (filter_way_empty),
      .way_retain_in    (filter_way_retain_int),
      .way_retain       (filter_way_retain),
      .fab_req_valid    (pm_req_valid),
      .fab_req_addr     (pm_req_addr),
      .switch_valid     (pm_switch_valid),
      .switch_socket    (pm_switch_socket),
      .link_pm          (pm_link_state),
      .req_taken        (pm_req_taken),
      .req_socket       (ls_it_req.data.socket),
      .snp_taken        (pm_snp_taken),
      .snp_socket       (ls_it_snp.data.socket),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .ack_wait         (ack_wait),
      .home_busy        (ot_home_busy),
      .answer_owed      (xs_answer_owed),
      .link_hold        (pm_link_hold),
      .link_wake        (pm_link_wake),
      .sleep_cycles     (pm_sleep_cycles),
      .standby_cycles   (pm_standby_cycles),
      .group_on_cycles  (pm_group_on_cycles),
      .cycles           (pm_cycles)
  );

endmodule
