// Concurrent forms of the link pair properties, bound into sfx_link_pair_fv.
module sfx_link_pair_sva
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [VCS-1:0] deliver,
    input logic [    7:0] deliver_number  [VCS],
    input logic [VCS-1:0] deliver_shape_ok,
    input logic [    7:0] delivered       [VCS],
    input logic [    7:0] sent            [VCS],

    input logic [15:0] credit_total[VCS],
    input logic [15:0] created     [VCS],
    input logic [15:0] returned    [VCS],

    input logic [7:0] watched_starts,
    input logic [7:0] limit_q
);

  localparam logic [15:0] FULL[VCS] = '{
      16'(link_req_credits(2)),
      16'(link_snp_credits(2)),
      16'(LINK_RSP_CREDITS),
      16'(LINK_DAT_CREDITS)
  };

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    // ORDER
    a_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        deliver[v] |-> deliver_number[v] == delivered[v] && deliver_shape_ok[v]);
    a_was_sent :
    assert property (@(posedge clk) disable iff (!rst_n) deliver[v] |-> delivered[v] != sent[v]);

    // CREDITS
    a_credit_sum :
    assert property (@(posedge clk) disable iff (!rst_n) credit_total[v] == FULL[v]);
    a_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) created[v] - returned[v] <= FULL[v]);
  end

  // REPLAY LIMIT
  a_replay_limit :
  assert property (@(posedge clk) disable iff (!rst_n) watched_starts <= limit_q);

endmodule

bind sfx_link_pair_fv sfx_link_pair_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .deliver         (deliver),
    .deliver_number  (deliver_number),
    .deliver_shape_ok(deliver_shape_ok),
    .delivered       (delivered),
    .sent            (sent),
    .credit_total    (credit_total),
    .created         (created),
    .returned        (returned),
    .watched_starts  (watched_starts),
    .limit_q         (limit_q)
);
