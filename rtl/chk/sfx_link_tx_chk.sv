// Checker for sfx_link_tx: input handshakes, credits, replay window and line order.
module sfx_link_tx_chk
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      tx_req_valid,
    input link_msg_t tx_req,
    input logic      tx_req_ready,
    input logic      tx_snp_valid,
    input link_msg_t tx_snp,
    input logic      tx_snp_ready,
    input logic      tx_rsp_valid,
    input link_msg_t tx_rsp,
    input logic      tx_rsp_ready,
    input logic      tx_dat_valid,
    input link_dat_t tx_dat,
    input logic      tx_dat_ready,

    input logic [LINK_CREDIT_W-1:0] credit     [VCS],
    input logic [LINK_CREDIT_W-1:0] owed       [VCS],
    input logic [LINK_CREDIT_W-1:0] credit_used[VCS],
    input logic [LINK_CREDIT_W-1:0] full_credit[VCS],

    input logic [     SEQ_W-1:0] window_used,
    input logic                  replay_start,
    input logic [     SEQ_W-1:0] replay_from,
    input logic [     SEQ_W-1:0] oldest,        // oldest unacknowledged flit after this cycle's ack
    input logic                  send_beat1,
    input logic                  send_replay,
    input logic                  send_link,
    input logic                  send_data,
    input logic                  send_ctrl,
    input logic                  send_credit,
    input logic                  send_new,
    input logic                  beat1_due,
    input logic                  enable,       // link up, usable and active
    input logic                  slot,         // a flit may be chosen this cycle
    input logic [           2:0] dq_count,
    input logic [LINK_DAT_W-1:0] dq_head,

    input logic  phy_tx_valid,
    input flit_t phy_tx_flit
);

  link_dat_t head;
  assign head = link_dat_t'(dq_head);

  // INPUT HANDSHAKES
  // Once the link stops (fatal, down or isolated) the senders drain their
  // entries and may withdraw a stalled message, so a hold is checked only
  // while the link stays enabled.
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_req_valid && !tx_req_ready && enable |=> !enable || tx_req_valid && $stable(
      tx_req
  ));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_snp_valid && !tx_snp_ready && enable |=> !enable || tx_snp_valid && $stable(
      tx_snp
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_rsp_valid && !tx_rsp_ready && enable |=> !enable || tx_rsp_valid && $stable(
      tx_rsp
  ));
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_dat_valid && !tx_dat_ready && enable |=> !enable || tx_dat_valid && $stable(
      tx_dat
  ));

  // CREDITS
  for (genvar v = 0; v < VCS; v++) begin : g_vc
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credit[v] <= full_credit[v]);
    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) owed[v] <= full_credit[v]);
    a_credit_spent_held :
    assert property (@(posedge clk) disable iff (!rst_n) credit_used[v] <= credit[v]);
  end

  // REPLAY WINDOW
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_used <= SEQ_W'(REPLAY_DEPTH));

  // One replay count serves because every replay starts at the oldest flit.
  a_replay_from_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |-> replay_from == oldest);

  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {send_beat1, send_replay, send_link, send_data, send_ctrl, send_credit}
  ));

  a_new_flit_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_new |-> window_used < SEQ_W'(REPLAY_DEPTH));

  // DATA LINES
  a_line_starts_at_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_data |-> dq_count >= 3'd2 && head.beat == 1'b0);
  // The second flit of a line takes the next flit slot, which is the next
  // cycle in duo and two cycles later in quad, unless the link stops first.
  logic beat1_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat1_owed <= 1'b0;
    end else if (send_data) begin
      beat1_owed <= 1'b1;
    end else if (send_beat1 || !enable) begin
      beat1_owed <= 1'b0;
    end
  end

  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat1_owed && slot && enable |-> beat1_due && send_beat1 && head.beat == 1'b1);
  a_beat1_owed :
  assert property (@(posedge clk) disable iff (!rst_n) send_beat1 |-> beat1_owed);

  // OUTPUT
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !phy_tx_valid);
  a_no_credit_unsequenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && (phy_tx_flit.trailer.kind == FLIT_IDLE ||
                       phy_tx_flit.trailer.kind == FLIT_LINK)
      |-> phy_tx_flit.trailer.credit_count == '0);

  // ONE CLASS OUT OF CREDIT
  logic starved_other_moves;

  always_comb begin
    starved_other_moves = 1'b0;
    for (int v = 0; v < VCS; v++) begin
      for (int w = 0; w < VCS; w++) begin
        if (v != w && credit[v] == '0 && credit_used[w] != '0) starved_other_moves = 1'b1;
      end
    end
  end

  c_starved_other_moves :
  cover property (@(posedge clk) disable iff (!rst_n) starved_other_moves);

endmodule
