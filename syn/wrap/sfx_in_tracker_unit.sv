// Flat-port top of the inbound tracker for unit synthesis.
module sfx_in_tracker_unit
  import sfx_pkg::*;
#(
    parameter  int SOCKETS       = 2,
    parameter  int ENTRIES       = IN_ENTRIES,
    parameter  int ACK_SLOTS     = ACK_ENTRIES,
    parameter  int SNOOP_ENTRIES = RSNP_ENTRIES,
    localparam int LINKS         = SOCKETS - 1,
    localparam int ERR_EVENTS    = 6             // one per error condition of the tracker
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           sfx_cfg_if.user                           cfg,
    input  logic                   [      LINKS-1:0] link_usable,
    input  logic                                     filter_ready,
    output logic                   [     GROUPS-1:0] group_req,
    output logic                   [MAX_SOCKETS-1:0] req_credit_return,
    output logic                   [MAX_SOCKETS-1:0] snp_credit_return,
           sfx_filter_if.client                      filter,
           sfx_search_if.requester                   xs_search,
           sfx_search_if.requester                   ot_search,
    output err_event_t             [ ERR_EVENTS-1:0] err,

    input logic link_req_in_valid,
    input link_msg_t link_req_in_data,
    output logic link_req_in_ready,
    input logic link_snp_in_valid,
    input link_msg_t link_snp_in_data,
    output logic link_snp_in_ready,
    input logic link_rsp_in_valid,
    input link_msg_t link_rsp_in_data,
    output logic link_rsp_in_ready,
    input logic link_dat_in_valid,
    input link_dat_t link_dat_in_data,
    output logic link_dat_in_ready,
    output logic link_rsp_valid,
    output link_msg_t link_rsp_data,
    input logic link_rsp_ready,
    output logic link_dat_valid,
    output link_dat_t link_dat_data,
    input logic link_dat_ready,
    output logic fab_req_out_valid,
    output fab_req_t fab_req_out_data,
    input logic fab_req_out_ready,
    output logic fab_snp_out_valid,
    output fab_snp_t fab_snp_out_data,
    input logic fab_snp_out_ready,
    output logic fab_rsp_out_valid,
    output fab_rsp_t fab_rsp_out_data,
    input logic fab_rsp_out_ready,
    output logic fab_dat_out_valid,
    output fab_dat_t fab_dat_out_data,
    input logic fab_dat_out_ready,
    input logic fab_rsp_in_valid,
    input fab_rsp_t fab_rsp_in_data,
    output logic fab_rsp_in_ready,
    input logic fab_dat_in_valid,
    input fab_dat_t fab_dat_in_data,
    output logic fab_dat_in_ready,
    input logic self_snoop_done_valid,
    input self_snoop_done_t self_snoop_done_data,
    output logic self_snoop_done_ready,
    output logic self_snoop_data_valid,
    output self_snoop_data_t self_snoop_data_data,
    input logic self_snoop_data_ready
);

  // STREAMS
  sfx_stream_if #(
      .T(link_msg_t)
  ) link_req_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) link_snp_in (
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
      .T(fab_req_t)
  ) fab_req_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_snp_t)
  ) fab_snp_out (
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
      .T(self_snoop_done_t)
  ) self_snoop_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(self_snoop_data_t)
  ) self_snoop_data (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign link_req_in.valid = link_req_in_valid;
  assign link_req_in.data = link_req_in_data;
  assign link_req_in_ready = link_req_in.ready;
  assign link_snp_in.valid = link_snp_in_valid;
  assign link_snp_in.data = link_snp_in_data;
  assign link_snp_in_ready = link_snp_in.ready;
  assign link_rsp_in.valid = link_rsp_in_valid;
  assign link_rsp_in.data = link_rsp_in_data;
  assign link_rsp_in_ready = link_rsp_in.ready;
  assign link_dat_in.valid = link_dat_in_valid;
  assign link_dat_in.data = link_dat_in_data;
  assign link_dat_in_ready = link_dat_in.ready;
  assign link_rsp_valid = link_rsp.valid;
  assign link_rsp_data = link_rsp.data;
  assign link_rsp.ready = link_rsp_ready;
  assign link_dat_valid = link_dat.valid;
  assign link_dat_data = link_dat.data;
  assign link_dat.ready = link_dat_ready;
  assign fab_req_out_valid = fab_req_out.valid;
  assign fab_req_out_data = fab_req_out.data;
  assign fab_req_out.ready = fab_req_out_ready;
  assign fab_snp_out_valid = fab_snp_out.valid;
  assign fab_snp_out_data = fab_snp_out.data;
  assign fab_snp_out.ready = fab_snp_out_ready;
  assign fab_rsp_out_valid = fab_rsp_out.valid;
  assign fab_rsp_out_data = fab_rsp_out.data;
  assign fab_rsp_out.ready = fab_rsp_out_ready;
  assign fab_dat_out_valid = fab_dat_out.valid;
  assign fab_dat_out_data = fab_dat_out.data;
  assign fab_dat_out.ready = fab_dat_out_ready;
  assign fab_rsp_in.valid = fab_rsp_in_valid;
  assign fab_rsp_in.data = fab_rsp_in_data;
  assign fab_rsp_in_ready = fab_rsp_in.ready;
  assign fab_dat_in.valid = fab_dat_in_valid;
  assign fab_dat_in.data = fab_dat_in_data;
  assign fab_dat_in_ready = fab_dat_in.ready;
  assign self_snoop_done.valid = self_snoop_done_valid;
  assign self_snoop_done.data = self_snoop_done_data;
  assign self_snoop_done_ready = self_snoop_done.ready;
  assign self_snoop_data_valid = self_snoop_data.valid;
  assign self_snoop_data_data = self_snoop_data.data;
  assign self_snoop_data.ready = self_snoop_data_ready;

  err_event_t err_unit[ERR_EVENTS];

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

  sfx_in_tracker #(
      .SOCKETS      (SOCKETS),
      .ENTRIES      (ENTRIES),
      .ACK_SLOTS    (ACK_SLOTS),
      .SNOOP_ENTRIES(SNOOP_ENTRIES)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link_usable(link_usable),
      .filter_ready(filter_ready),
      .group_req(group_req),
      .group_clk(group_clk),
      .link_req_in(link_req_in.dst),
      .link_snp_in(link_snp_in.dst),
      .link_rsp_in(link_rsp_in.dst),
      .link_dat_in(link_dat_in.dst),
      .link_rsp(link_rsp.src),
      .link_dat(link_dat.src),
      .fab_req_out(fab_req_out.src),
      .fab_snp_out(fab_snp_out.src),
      .fab_rsp_out(fab_rsp_out.src),
      .fab_dat_out(fab_dat_out.src),
      .fab_rsp_in(fab_rsp_in.dst),
      .fab_dat_in(fab_dat_in.dst),
      .self_snoop_done(self_snoop_done.dst),
      .self_snoop_data(self_snoop_data.src),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .filter(filter),
      .xs_search(xs_search),
      .ot_search(ot_search),
      .err(err_unit)
  );

  for (genvar e = 0; e < ERR_EVENTS; e++) begin : g_err
    assign err[e] = err_unit[e];
  end

endmodule
