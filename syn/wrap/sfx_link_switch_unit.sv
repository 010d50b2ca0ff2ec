// Flat-port top of the link switch for unit synthesis.
module sfx_link_switch_unit
  import sfx_pkg::*;
#(
    parameter  int SOCKETS = 4,
    localparam int LINKS   = SOCKETS - 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  socket_t                     socket_id,
    input  logic                        ot_req_valid,
    input  link_msg_t                   ot_req_data,
    output logic                        ot_req_ready,
    input  logic                        xs_snp_valid,
    input  link_msg_t                   xs_snp_data,
    output logic                        xs_snp_ready,
    input  logic                        ot_rsp_valid,
    input  link_msg_t                   ot_rsp_data,
    output logic                        ot_rsp_ready,
    input  logic                        it_rsp_valid,
    input  link_msg_t                   it_rsp_data,
    output logic                        it_rsp_ready,
    input  logic                        ot_dat_valid,
    input  link_dat_t                   ot_dat_data,
    output logic                        ot_dat_ready,
    input  logic                        it_dat_valid,
    input  link_dat_t                   it_dat_data,
    output logic                        it_dat_ready,
    output logic                        it_req_in_valid,
    output link_msg_t                   it_req_in_data,
    input  logic                        it_req_in_ready,
    output logic                        it_snp_in_valid,
    output link_msg_t                   it_snp_in_data,
    input  logic                        it_snp_in_ready,
    output logic                        ot_rsp_in_valid,
    output link_msg_t                   ot_rsp_in_data,
    input  logic                        ot_rsp_in_ready,
    output logic                        it_rsp_in_valid,
    output link_msg_t                   it_rsp_in_data,
    input  logic                        it_rsp_in_ready,
    output logic                        xs_rsp_in_valid,
    output link_msg_t                   xs_rsp_in_data,
    input  logic                        xs_rsp_in_ready,
    output logic                        ot_dat_in_valid,
    output link_dat_t                   ot_dat_in_data,
    input  logic                        ot_dat_in_ready,
    output logic                        it_dat_in_valid,
    output link_dat_t                   it_dat_in_data,
    input  logic                        it_dat_in_ready,
    output logic                        xs_dat_in_valid,
    output link_dat_t                   xs_dat_in_data,
    input  logic                        xs_dat_in_ready,
    input  logic      [MAX_SOCKETS-1:0] req_credit_return,
    input  logic      [MAX_SOCKETS-1:0] snp_credit_return,
    output logic      [      LINKS-1:0] tx_req_valid,
    output link_msg_t                   tx_req                [LINKS],
    input  logic      [      LINKS-1:0] tx_req_ready,
    output logic      [      LINKS-1:0] tx_snp_valid,
    output link_msg_t                   tx_snp                [LINKS],
    input  logic      [      LINKS-1:0] tx_snp_ready,
    output logic      [      LINKS-1:0] tx_rsp_valid,
    output link_msg_t                   tx_rsp                [LINKS],
    input  logic      [      LINKS-1:0] tx_rsp_ready,
    output logic      [      LINKS-1:0] tx_dat_valid,
    output link_dat_t                   tx_dat                [LINKS],
    input  logic      [      LINKS-1:0] tx_dat_ready,
    input  logic      [      LINKS-1:0] rx_req_valid,
    input  link_msg_t                   rx_req                [LINKS],
    output logic      [      LINKS-1:0] rx_req_ready,
    input  logic      [      LINKS-1:0] rx_snp_valid,
    input  link_msg_t                   rx_snp                [LINKS],
    output logic      [      LINKS-1:0] rx_snp_ready,
    input  logic      [      LINKS-1:0] rx_rsp_valid,
    input  link_msg_t                   rx_rsp                [LINKS],
    output logic      [      LINKS-1:0] rx_rsp_ready,
    input  logic      [      LINKS-1:0] rx_dat_valid,
    input  link_dat_t                   rx_dat                [LINKS],
    output logic      [      LINKS-1:0] rx_dat_ready,
    output logic      [      LINKS-1:0] link_req_credit_return,
    output logic      [      LINKS-1:0] link_snp_credit_return
);

  // STREAMS
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) xs_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_req_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_snp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) xs_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ot_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) it_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) xs_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ot_req.valid = ot_req_valid;
  assign ot_req.data = ot_req_data;
  assign ot_req_ready = ot_req.ready;
  assign xs_snp.valid = xs_snp_valid;
  assign xs_snp.data = xs_snp_data;
  assign xs_snp_ready = xs_snp.ready;
  assign ot_rsp.valid = ot_rsp_valid;
  assign ot_rsp.data = ot_rsp_data;
  assign ot_rsp_ready = ot_rsp.ready;
  assign it_rsp.valid = it_rsp_valid;
  assign it_rsp.data = it_rsp_data;
  assign it_rsp_ready = it_rsp.ready;
  assign ot_dat.valid = ot_dat_valid;
  assign ot_dat.data = ot_dat_data;
  assign ot_dat_ready = ot_dat.ready;
  assign it_dat.valid = it_dat_valid;
  assign it_dat.data = it_dat_data;
  assign it_dat_ready = it_dat.ready;
  assign it_req_in_valid = it_req_in.valid;
  assign it_req_in_data = it_req_in.data;
  assign it_req_in.ready = it_req_in_ready;
  assign it_snp_in_valid = it_snp_in.valid;
  assign it_snp_in_data = it_snp_in.data;
  assign it_snp_in.ready = it_snp_in_ready;
  assign ot_rsp_in_valid = ot_rsp_in.valid;
  assign ot_rsp_in_data = ot_rsp_in.data;
  assign ot_rsp_in.ready = ot_rsp_in_ready;
  assign it_rsp_in_valid = it_rsp_in.valid;
  assign it_rsp_in_data = it_rsp_in.data;
  assign it_rsp_in.ready = it_rsp_in_ready;
  assign xs_rsp_in_valid = xs_rsp_in.valid;
  assign xs_rsp_in_data = xs_rsp_in.data;
  assign xs_rsp_in.ready = xs_rsp_in_ready;
  assign ot_dat_in_valid = ot_dat_in.valid;
  assign ot_dat_in_data = ot_dat_in.data;
  assign ot_dat_in.ready = ot_dat_in_ready;
  assign it_dat_in_valid = it_dat_in.valid;
  assign it_dat_in_data = it_dat_in.data;
  assign it_dat_in.ready = it_dat_in_ready;
  assign xs_dat_in_valid = xs_dat_in.valid;
  assign xs_dat_in_data = xs_dat_in.data;
  assign xs_dat_in.ready = xs_dat_in_ready;

  sfx_link_switch #(
      .SOCKETS(SOCKETS)
  ) u_link_switch (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .ot_req(ot_req.dst),
      .xs_snp(xs_snp.dst),
      .ot_rsp(ot_rsp.dst),
      .it_rsp(it_rsp.dst),
      .ot_dat(ot_dat.dst),
      .it_dat(it_dat.dst),
      .it_req_in(it_req_in.src),
      .it_snp_in(it_snp_in.src),
      .ot_rsp_in(ot_rsp_in.src),
      .it_rsp_in(it_rsp_in.src),
      .xs_rsp_in(xs_rsp_in.src),
      .ot_dat_in(ot_dat_in.src),
      .it_dat_in(it_dat_in.src),
      .xs_dat_in(xs_dat_in.src),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .tx_req_valid(tx_req_valid),
      .tx_req(tx_req),
      .tx_req_ready(tx_req_ready),
      .tx_snp_valid(tx_snp_valid),
      .tx_snp(tx_snp),
      .tx_snp_ready(tx_snp_ready),
      .tx_rsp_valid(tx_rsp_valid),
      .tx_rsp(tx_rsp),
      .tx_rsp_ready(tx_rsp_ready),
      .tx_dat_valid(tx_dat_valid),
      .tx_dat(tx_dat),
      .tx_dat_ready(tx_dat_ready),
      .rx_req_valid(rx_req_valid),
      .rx_req(rx_req),
      .rx_req_ready(rx_req_ready),
      .rx_snp_valid(rx_snp_valid),
      .rx_snp(rx_snp),
      .rx_snp_ready(rx_snp_ready),
      .rx_rsp_valid(rx_rsp_valid),
      .rx_rsp(rx_rsp),
      .rx_rsp_ready(rx_rsp_ready),
      .rx_dat_valid(rx_dat_valid),
      .rx_dat(rx_dat),
      .rx_dat_ready(rx_dat_ready),
      .link_req_credit_return(link_req_credit_return),
      .link_snp_credit_return(link_snp_credit_return)
  );

endmodule
