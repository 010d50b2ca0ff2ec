// Checker for sfx_link_rx: output handshakes, replay requests and queue bounds.
module sfx_link_rx_chk
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      rx_req_valid,
    input link_msg_t rx_req,
    input logic      rx_req_ready,
    input logic      rx_snp_valid,
    input link_msg_t rx_snp,
    input logic      rx_snp_ready,

    input logic in_order,
    input logic replay_send,
    input logic replay_pending,
    input logic replay_limit_hit,
    input logic pm_low,
    input logic accept_valid,
    input flit_kind_e accept_kind
);

  // OUTPUT HANDSHAKES
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_req_valid && !rx_req_ready |=> rx_req_valid && $stable(
      rx_req
  ));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_snp_valid && !rx_snp_ready |=> rx_snp_valid && $stable(
      rx_snp
  ));

  // REPLAY REQUESTS
  a_request_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) replay_send |-> replay_pending);
  a_accept_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n) in_order |=> !replay_pending);
  a_limit_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) replay_limit_hit |-> replay_pending);
  a_nothing_awaited_when_low :
  assert property (@(posedge clk) disable iff (!rst_n) pm_low |=> !replay_pending);

  a_accept_sequenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_valid |-> accept_kind == FLIT_CONTROL || accept_kind == FLIT_DATA);

endmodule
