// Flat-port top of the outbound tracker for unit synthesis.
module sfx_out_tracker_unit
  import sfx_pkg::*;
#(
    parameter  int SOCKETS    = 2,
    parameter  int ENTRIES    = OUT_ENTRIES,
    localparam int LINKS      = SOCKETS - 1,
    localparam int ERR_EVENTS = 6
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           sfx_cfg_if.user                           cfg,
    input  logic                   [      LINKS-1:0] link_usable,
    output logic                   [     GROUPS-1:0] group_req,
           sfx_req_arb_if.arbiter                    arb,
           sfx_search_if.responder                   search,
    output logic                   [MAX_SOCKETS-1:0] home_busy,
    output err_event_t                               err        [ERR_EVENTS],

    input  logic      fab_rsp_in_valid,
    input  fab_rsp_t  fab_rsp_in_data,
    output logic      fab_rsp_in_ready,
    input  logic      fab_dat_in_valid,
    input  fab_dat_t  fab_dat_in_data,
    output logic      fab_dat_in_ready,
    output logic      fab_rsp_out_valid,
    output fab_rsp_t  fab_rsp_out_data,
    input  logic      fab_rsp_out_ready,
    output logic      fab_dat_out_valid,
    output fab_dat_t  fab_dat_out_data,
    input  logic      fab_dat_out_ready,
    output logic      link_req_valid,
    output link_msg_t link_req_data,
    input  logic      link_req_ready,
    output logic      link_rsp_valid,
    output link_msg_t link_rsp_data,
    input  logic      link_rsp_ready,
    output logic      link_dat_valid,
    output link_dat_t link_dat_data,
    input  logic      link_dat_ready,
    input  logic      link_rsp_in_valid,
    input  link_msg_t link_rsp_in_data,
    output logic      link_rsp_in_ready,
    input  logic      link_dat_in_valid,
    input  link_dat_t link_dat_in_data,
    output logic      link_dat_in_ready
);

  // STREAMS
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
  ) link_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) link_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) link_dat (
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

  assign fab_rsp_in.valid  = fab_rsp_in_valid;
  assign fab_rsp_in.data   = fab_rsp_in_data;
  assign fab_rsp_in_ready  = fab_rsp_in.ready;
  assign fab_dat_in.valid  = fab_dat_in_valid;
  assign fab_dat_in.data   = fab_dat_in_data;
  assign fab_dat_in_ready  = fab_dat_in.ready;
  assign fab_rsp_out_valid = fab_rsp_out.valid;
  assign fab_rsp_out_data  = fab_rsp_out.data;
  assign fab_rsp_out.ready = fab_rsp_out_ready;
  assign fab_dat_out_valid = fab_dat_out.valid;
  assign fab_dat_out_data  = fab_dat_out.data;
  assign fab_dat_out.ready = fab_dat_out_ready;
  assign link_req_valid    = link_req.valid;
  assign link_req_data     = link_req.data;
  assign link_req.ready    = link_req_ready;
  assign link_rsp_valid    = link_rsp.valid;
  assign link_rsp_data     = link_rsp.data;
  assign link_rsp.ready    = link_rsp_ready;
  assign link_dat_valid    = link_dat.valid;
  assign link_dat_data     = link_dat.data;
  assign link_dat.ready    = link_dat_ready;
  assign link_rsp_in.valid = link_rsp_in_valid;
  assign link_rsp_in.data  = link_rsp_in_data;
  assign link_rsp_in_ready = link_rsp_in.ready;
  assign link_dat_in.valid = link_dat_in_valid;
  assign link_dat_in.data  = link_dat_in_data;
  assign link_dat_in_ready = link_dat_in.ready;

  // GROUP CLOCK GATES
  // The enables are those of sfx_power_mgr, so that the group clocks reach
  // the entry flops through the ICG cells as they do in the bridge.
  logic [GROUPS-1:0] group_enable;
  logic [GROUPS-1:0] group_clk;

  assign group_enable = group_req | cfg.group_force_on | {GROUPS{!rst_n}};

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    sfx_clock_gate u_gate (
        .clk    (clk),
        .en     (group_enable[g]),
        .test_en(1'b0),
        .gclk   (group_clk[g])
    );
  end

  sfx_out_tracker #(
      .SOCKETS(SOCKETS),
      .ENTRIES(ENTRIES)
  ) u_out_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .link_usable(link_usable),
      .group_req  (group_req),
      .group_clk  (group_clk),
      .arb        (arb),
      .fab_rsp_in (fab_rsp_in.dst),
      .fab_dat_in (fab_dat_in.dst),
      .fab_rsp_out(fab_rsp_out.src),
      .fab_dat_out(fab_dat_out.src),
      .link_req   (link_req.src),
      .link_rsp   (link_rsp.src),
      .link_dat   (link_dat.src),
      .link_rsp_in(link_rsp_in.dst),
      .link_dat_in(link_dat_in.dst),
      .search     (search),
      .home_busy  (home_busy),
      .err        (err)
  );

endmodule
