// Checker for sfx_link_switch: always-ready unit inputs, held and merged streams, whole lines.
module sfx_link_switch_chk
  import sfx_pkg::*;
#(
    parameter  int SOCKETS = 2,
    localparam int LINKS   = SOCKETS - 1
) (
    input logic clk,
    input logic rst_n,

    input logic ot_rsp_in_valid,
    input logic ot_rsp_in_ready,
    input logic it_rsp_in_valid,
    input logic it_rsp_in_ready,
    input logic xs_rsp_in_valid,
    input logic xs_rsp_in_ready,
    input logic ot_dat_in_valid,
    input logic ot_dat_in_ready,
    input logic it_dat_in_valid,
    input logic it_dat_in_ready,
    input logic xs_dat_in_valid,
    input logic xs_dat_in_ready,

    input logic      it_req_in_valid,
    input logic      it_req_in_ready,
    input link_msg_t it_req_in_data,
    input logic      it_snp_in_valid,
    input logic      it_snp_in_ready,
    input link_msg_t it_snp_in_data,

    input logic      [LINKS-1:0] tx_dat_valid,
    input logic      [LINKS-1:0] tx_dat_ready,
    input link_dat_t             tx_dat      [LINKS],

    input logic      [LINKS-1:0] rx_rsp_valid,
    input logic      [      1:0] rsp_unit    [LINKS],
    input logic      [LINKS-1:0] rx_dat_valid,
    input logic      [      1:0] dat_unit    [LINKS],
    input logic      [LINKS-1:0] rx_req_valid,
    input link_msg_t             rx_req      [LINKS]
);

  localparam int UNITS = 3;

  logic [UNITS-1:0] rsp_unit_valid;  // unit input valid, by unit number
  logic [UNITS-1:0] dat_unit_valid;

  assign rsp_unit_valid = {xs_rsp_in_valid, it_rsp_in_valid, ot_rsp_in_valid};
  assign dat_unit_valid = {xs_dat_in_valid, it_dat_in_valid, ot_dat_in_valid};

  // UNITS ALWAYS ACCEPT RSP AND DAT
  a_ot_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ot_rsp_in_valid |-> ot_rsp_in_ready);
  a_it_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) it_rsp_in_valid |-> it_rsp_in_ready);
  a_xs_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) xs_rsp_in_valid |-> xs_rsp_in_ready);
  a_ot_dat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ot_dat_in_valid |-> ot_dat_in_ready);
  a_it_dat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) it_dat_in_valid |-> it_dat_in_ready);
  a_xs_dat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) xs_dat_in_valid |-> xs_dat_in_ready);

  // MERGED STREAMS HELD WHILE STALLED
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_req_in_valid && !it_req_in_ready |=> it_req_in_valid && $stable(
      it_req_in_data
  ));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_snp_in_valid && !it_snp_in_ready |=> it_snp_in_valid && $stable(
      it_snp_in_data
  ));

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    // the two flits of a line are consecutive DAT messages on the link
    logic mid_line;
    logic accept;

    assign accept = tx_dat_valid[l] && tx_dat_ready[l];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mid_line <= 1'b0;
      end else if (accept) begin
        mid_line <= !tx_dat[l].beat;
      end
    end

    a_line_whole :
    assert property (@(posedge clk) disable iff (!rst_n) accept |-> tx_dat[l].beat == mid_line);

    // MERGE
    // A unit is never idle while a link offers it a message.
    a_rsp_unit_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_rsp_valid[l] |-> rsp_unit_valid[rsp_unit[l]]);
    a_dat_unit_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_dat_valid[l] |-> dat_unit_valid[dat_unit[l]]);
  end

  // SAME-LINE REQUESTS FROM TWO SOCKETS
  if (LINKS > 1) begin : g_same_line
    logic same_line;

    always_comb begin
      same_line = 1'b0;
      for (int a = 0; a < LINKS; a++) begin
        for (int b = a + 1; b < LINKS; b++) begin
          if (rx_req_valid[a] && rx_req_valid[b] && rx_req[a].addr == rx_req[b].addr) begin
            same_line = 1'b1;
          end
        end
      end
    end

    c_same_line_requests :
    cover property (@(posedge clk) disable iff (!rst_n) same_line);
  end

endmodule
