// Link transmitter output: stage register, trailer, CRC and the PHY flit register.
module sfx_link_tx_out
  import sfx_pkg::*;
  import sfx_link_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic slot,  // a flit may be chosen this cycle
    input logic replay_limit_hit,

    // TRAILER AND LINK FLIT FIELDS
    input logic      [SEQ_W-1:0] ack,
    input link_ctl_e             pm_ctl,
    input pm_state_e             pm_state,

    sfx_link_tx_if.out tx,

    output logic  phy_tx_valid,
    output flit_t phy_tx_flit,

    // EVENTS, WITH phy_tx_valid
    output logic sent_data_first,  // data flit sent for the first time
    output logic sent_replayed  // flit resent
);

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  logic stage_valid;
  logic stage_replay;
  logic stage_request;  // replay request, named from the ack of its own flit
  flit_kind_e stage_kind;
  logic [SEQ_W-1:0] stage_seq;
  replay_entry_t stage_entry;
  replay_entry_t stage_entry_next;
  replay_entry_t out_entry;
  flit_t out_flit;
  logic [CRC_W-1:0] out_crc;
  logic out_valid;

  // ---------------------------------------------------------------------------
  // STAGE REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      stage_replay  <= 1'b0;
      stage_request <= 1'b0;
      stage_kind    <= FLIT_IDLE;
      stage_seq     <= '0;
    end else begin
      stage_valid   <= enable && slot && !replay_limit_hit;
      stage_replay  <= tx.send_replay;
      stage_request <= tx.send_link && tx.link_replay;
      stage_seq     <= tx.send_replay ? tx.replay_ptr : tx.next_seq;
      if (tx.send_new) begin
        stage_kind <= tx.new_entry.is_data ? FLIT_DATA : FLIT_CONTROL;
      end else if (tx.send_link) begin
        stage_kind <= FLIT_LINK;
      end else begin
        stage_kind <= FLIT_IDLE;
      end
    end
  end

  always_comb begin
    stage_entry_next = '0;
    if (tx.send_new) begin
      stage_entry_next = tx.new_entry;
    end else if (tx.send_link && tx.link_replay) begin
      stage_entry_next.kind_field = KIND_FIELD_W'(LCTL_REPLAY_REQ);
    end else if (tx.send_link) begin
      stage_entry_next.kind_field = KIND_FIELD_W'(pm_ctl);
      stage_entry_next.payload = FLIT_PAYLOAD_W'(pm_state);
    end
  end

  always_ff @(posedge clk) begin
    stage_entry <= stage_entry_next;
  end

  // ---------------------------------------------------------------------------
  // TRAILER AND CRC
  // ---------------------------------------------------------------------------
  assign out_entry = stage_replay ? tx.replay_entry : stage_entry;

  // A replay request names the flit after the ack that it carries. The
  // receiver may accept a flit between the choice and this stage, and a
  // number taken at the choice could then fall below the ack.
  always_comb begin
    out_flit = '0;
    out_flit.payload = out_entry.payload;
    if (stage_request) begin
      out_flit.payload = FLIT_PAYLOAD_W'(SEQ_W'(ack + SEQ_W'(1)));
    end
    out_flit.trailer.kind_field = out_entry.kind_field;
    out_flit.trailer.ack = ack;
    if (stage_replay) begin
      out_flit.trailer.kind = out_entry.is_data ? FLIT_DATA : FLIT_CONTROL;
    end else begin
      out_flit.trailer.kind = stage_kind;
    end
    if (out_flit.trailer.kind == FLIT_DATA || out_flit.trailer.kind == FLIT_CONTROL) begin
      out_flit.trailer.seq = stage_seq;
      out_flit.trailer.credit_vc = out_entry.credit_vc;
      out_flit.trailer.credit_count = out_entry.credit_count;
    end
  end

  sfx_link_crc16 u_crc (
      .message({out_flit.trailer[CRC_MSG_W-FLIT_PAYLOAD_W-1:0], out_flit.payload}),
      .crc    (out_crc)
  );

  // ---------------------------------------------------------------------------
  // PHY REGISTER
  // ---------------------------------------------------------------------------
  assign out_valid = stage_valid && enable && !replay_limit_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_tx_valid    <= 1'b0;
      sent_data_first <= 1'b0;
      sent_replayed   <= 1'b0;
    end else begin
      phy_tx_valid    <= out_valid;
      sent_data_first <= out_valid && !stage_replay && stage_kind == FLIT_DATA;
      sent_replayed   <= out_valid && stage_replay;
    end
  end

  always_ff @(posedge clk) begin
    phy_tx_flit <= {out_crc, out_flit[FLIT_W-CRC_W-1:0]};
  end

endmodule
