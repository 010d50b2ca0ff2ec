// Flat-port top of the export snoop engine for unit synthesis.
module sfx_export_snoop_unit
  import sfx_pkg::*;
#(
    parameter  int SOCKETS          = 2,
    parameter  int FOREIGN_ENTRIES  = XSNP_ENTRIES,
    parameter  int EVICTION_ENTRIES = EVICT_ENTRIES,
    localparam int LINKS            = SOCKETS - 1,
    localparam int ERR_EVENTS       = 5
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           sfx_cfg_if.user                          cfg,
    input  logic                   [     LINKS-1:0] link_usable,
    input  logic                                    filter_ready,
           sfx_filter_if.client                     filter,
           sfx_search_if.responder                  search,
    output logic                   [MAX_SOCKETS-1:0] answer_owed,
    output err_event_t             [ERR_EVENTS-1:0] err,

    input logic fab_snp_in_valid,
    input fab_snp_t fab_snp_in_data,
    output logic fab_snp_in_ready,
    input logic fab_rsp_in_valid,
    input fab_rsp_t fab_rsp_in_data,
    output logic fab_rsp_in_ready,
    output logic fab_req_out_valid,
    output fab_req_t fab_req_out_data,
    input logic fab_req_out_ready,
    output logic fab_rsp_out_valid,
    output fab_rsp_t fab_rsp_out_data,
    input logic fab_rsp_out_ready,
    output logic fab_dat_out_valid,
    output fab_dat_t fab_dat_out_data,
    input logic fab_dat_out_ready,
    output logic link_snp_valid,
    output link_msg_t link_snp_data,
    input logic link_snp_ready,
    input logic link_rsp_in_valid,
    input link_msg_t link_rsp_in_data,
    output logic link_rsp_in_ready,
    input logic link_dat_in_valid,
    input link_dat_t link_dat_in_data,
    output logic link_dat_in_ready,
    output logic self_snoop_done_valid,
    output self_snoop_done_t self_snoop_done_data,
    input logic self_snoop_done_ready,
    input logic self_snoop_data_valid,
    input self_snoop_data_t self_snoop_data_data,
    output logic self_snoop_data_ready
);

  // STREAMS
  sfx_stream_if #(
      .T(fab_snp_t)
  ) fab_snp_in (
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
      .T(fab_req_t)
  ) fab_req_out (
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
  ) link_snp (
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

  assign fab_snp_in.valid = fab_snp_in_valid;
  assign fab_snp_in.data = fab_snp_in_data;
  assign fab_snp_in_ready = fab_snp_in.ready;
  assign fab_rsp_in.valid = fab_rsp_in_valid;
  assign fab_rsp_in.data = fab_rsp_in_data;
  assign fab_rsp_in_ready = fab_rsp_in.ready;
  assign fab_req_out_valid = fab_req_out.valid;
  assign fab_req_out_data = fab_req_out.data;
  assign fab_req_out.ready = fab_req_out_ready;
  assign fab_rsp_out_valid = fab_rsp_out.valid;
  assign fab_rsp_out_data = fab_rsp_out.data;
  assign fab_rsp_out.ready = fab_rsp_out_ready;
  assign fab_dat_out_valid = fab_dat_out.valid;
  assign fab_dat_out_data = fab_dat_out.data;
  assign fab_dat_out.ready = fab_dat_out_ready;
  assign link_snp_valid = link_snp.valid;
  assign link_snp_data = link_snp.data;
  assign link_snp.ready = link_snp_ready;
  assign link_rsp_in.valid = link_rsp_in_valid;
  assign link_rsp_in.data = link_rsp_in_data;
  assign link_rsp_in_ready = link_rsp_in.ready;
  assign link_dat_in.valid = link_dat_in_valid;
  assign link_dat_in.data = link_dat_in_data;
  assign link_dat_in_ready = link_dat_in.ready;
  assign self_snoop_done_valid = self_snoop_done.valid;
  assign self_snoop_done_data = self_snoop_done.data;
  assign self_snoop_done.ready = self_snoop_done_ready;
  assign self_snoop_data.valid = self_snoop_data_valid;
  assign self_snoop_data.data = self_snoop_data_data;
  assign self_snoop_data_ready = self_snoop_data.ready;

  err_event_t err_events[ERR_EVENTS];

  for (genvar e = 0; e < ERR_EVENTS; e++) begin : g_err
    assign err[e] = err_events[e];
  end

  sfx_export_snoop #(
      .SOCKETS         (SOCKETS),
      .FOREIGN_ENTRIES (FOREIGN_ENTRIES),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link_usable(link_usable),
      .filter_ready(filter_ready),
      .fab_snp_in(fab_snp_in.dst),
      .fab_rsp_in(fab_rsp_in.dst),
      .fab_req_out(fab_req_out.src),
      .fab_rsp_out(fab_rsp_out.src),
      .fab_dat_out(fab_dat_out.src),
      .link_snp(link_snp.src),
      .link_rsp_in(link_rsp_in.dst),
      .link_dat_in(link_dat_in.dst),
      .self_snoop_done(self_snoop_done.src),
      .self_snoop_data(self_snoop_data.dst),
      .filter(filter),
      .search(search),
      .answer_owed(answer_owed),
      .err(err_events)
  );

endmodule
