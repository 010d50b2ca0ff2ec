// Link transmitter credits: peer receive slots and the credit returns owed to the peer.
module sfx_link_tx_credit
  import sfx_pkg::*;
  import sfx_link_tx_pkg::*;
#(
    parameter int SOCKETS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic filter_ready,

    input logic req_credit_return,
    input logic snp_credit_return,

    // FROM THE RECEIVER
    input logic                      peer_credit_valid,
    input vc_e                       peer_credit_vc,
    input logic [CREDIT_COUNT_W-1:0] peer_credit_count,
    input logic                      owe_rsp,
    input logic                      owe_dat,

    sfx_link_tx_if.credits tx,

    output logic busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND DECLARATIONS
  // ---------------------------------------------------------------------------
  localparam logic [CREDIT_COUNT_W-1:0] CREDIT_COUNT_MAX = '1;

  typedef logic [LINK_CREDIT_W-1:0] credit_t;

  localparam credit_t FULL_REQ = credit_t'(link_req_credits(SOCKETS));
  localparam credit_t FULL_SNP = credit_t'(link_snp_credits(SOCKETS));
  localparam credit_t FULL_RSP = credit_t'(LINK_RSP_CREDITS);
  localparam credit_t FULL_DAT = credit_t'(LINK_DAT_CREDITS);

  credit_t full_credit[VCS];
  credit_t credit[VCS];  // peer receive slots we may use
  credit_t owed[VCS];  // own receive slots not yet returned to the peer
  credit_t credit_used[VCS];
  credit_t credit_gain[VCS];
  credit_t owed_gain[VCS];
  credit_t owed_left[VCS];
  credit_t owed_offer[VCS];
  credit_t owed_kept[VCS];
  credit_t owed_next[VCS];
  credit_t credit_next[VCS];

  logic [VCS-1:0] credit_eligible;
  logic [1:0] credit_rr;
  vc_e credit_pick;
  logic credit_pick_valid;

  // ---------------------------------------------------------------------------
  // CREDIT RETURN CHOICE
  // ---------------------------------------------------------------------------
  // REQ credits stand for inbound entries, which are not usable before the
  // filter reset sweep ends.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      credit_eligible[v] = owed[v] != '0 && (v != int'(VC_REQ) || filter_ready);
    end
  end

  // Each VC's offer is formed in parallel with the pick, which then selects it.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      if (owed[v] > credit_t'(CREDIT_COUNT_MAX)) begin
        owed_offer[v] = credit_t'(CREDIT_COUNT_MAX);
      end else begin
        owed_offer[v] = owed[v];
      end
    end
  end

  always_comb begin
    logic [1:0] v;
    credit_pick = VC_REQ;
    credit_pick_valid = 1'b0;
    for (int k = VCS - 1; k >= 0; k--) begin
      v = credit_rr + 2'(k);
      if (credit_eligible[v]) begin
        credit_pick = vc_e'(v);
        credit_pick_valid = 1'b1;
      end
    end
  end

  assign tx.credit_valid = credit_pick_valid;
  assign tx.credit_vc = credit_pick;
  assign tx.credit_count = credit_pick_valid ? CREDIT_COUNT_W'(owed_offer[credit_pick]) : '0;

  // ---------------------------------------------------------------------------
  // CREDIT COUNTERS
  // ---------------------------------------------------------------------------
  assign full_credit[VC_REQ] = FULL_REQ;
  assign full_credit[VC_SNP] = FULL_SNP;
  assign full_credit[VC_RSP] = FULL_RSP;
  assign full_credit[VC_DAT] = FULL_DAT;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      credit_used[v] = '0;
      credit_gain[v] = '0;
      if (v < HDR_VCS) begin
        credit_used[v] = credit_t'(tx.hdr_pop[v]);
      end
      if (peer_credit_valid && peer_credit_vc == vc_e'(v)) begin
        credit_gain[v] = credit_t'(peer_credit_count);
      end
    end
    credit_used[VC_DAT] = credit_t'(tx.dat_pop);
    owed_gain[VC_REQ]   = credit_t'(req_credit_return);
    owed_gain[VC_SNP]   = credit_t'(snp_credit_return);
    owed_gain[VC_RSP]   = credit_t'(owe_rsp);
    owed_gain[VC_DAT]   = credit_t'(owe_dat);
  end

  // The sums that do not depend on the flit choice are formed first, so the
  // late choice only drives the final select.
  always_comb begin
    credit_t credit_kept;
    credit_t credit_less [HDRS_PER_FLIT+1];
    for (int v = 0; v < VCS; v++) begin
      credit_kept = credit[v] + credit_gain[v];
      for (int k = 0; k <= HDRS_PER_FLIT; k++) begin
        credit_less[k] = credit_kept - credit_t'(k);
      end
      credit_next[v] = credit_less[credit_used[v][TAKE_W-1:0]];
      owed_kept[v]   = owed[v] + owed_gain[v];
      owed_left[v]   = owed_kept[v] - owed_offer[v];
      owed_next[v]   = owed_kept[v];
      if (tx.send_new && credit_pick_valid && credit_pick == vc_e'(v)) begin
        owed_next[v] = owed_left[v];
      end
    end
  end

  // The receive slots of this side are owed to the peer from reset on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_rr <= '0;
      for (int v = 0; v < VCS; v++) begin
        credit[v] <= '0;
        owed[v]   <= full_credit[v];
      end
    end else begin
      if (tx.send_new && credit_pick_valid) begin
        credit_rr <= 2'(credit_pick) + 2'd1;
      end
      for (int v = 0; v < VCS; v++) begin
        credit[v] <= credit_next[v];
        owed[v]   <= owed_next[v];
      end
    end
  end

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      tx.credit[v] = credit[v];
    end
  end

  // ---------------------------------------------------------------------------
  // BUSY
  // ---------------------------------------------------------------------------
  always_comb begin
    busy = 1'b0;
    for (int v = 0; v < VCS; v++) begin
      if (owed[v] != '0 || credit[v] != full_credit[v]) begin
        busy = 1'b1;
      end
    end
  end

endmodule
