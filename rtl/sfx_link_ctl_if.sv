// Link receiver to transmitter: acknowledgements, replay requests and credits.
interface sfx_link_ctl_if;
  import sfx_pkg::*;

  // OWN RECEIVER STATE
  logic [SEQ_W-1:0] ack;  // last sequence number received in order
  logic replay_send;  // send LCTL_REPLAY_REQ for ack + 1, held until replay_sent
  logic replay_sent;

  // FROM THE PEER TRANSMITTER
  logic peer_ack_valid;
  logic [SEQ_W-1:0] peer_ack;
  logic peer_replay_valid;
  logic [SEQ_W-1:0] peer_replay_seq;
  logic peer_credit_valid;
  vc_e peer_credit_vc;
  logic [CREDIT_COUNT_W-1:0] peer_credit_count;

  // RECEIVE SLOTS FREED
  logic owe_rsp;
  logic owe_dat;

  modport rx(
      output ack,
      output replay_send,
      input replay_sent,
      output peer_ack_valid,
      output peer_ack,
      output peer_replay_valid,
      output peer_replay_seq,
      output peer_credit_valid,
      output peer_credit_vc,
      output peer_credit_count,
      output owe_rsp,
      output owe_dat
  );

  modport tx(
      input ack,
      input replay_send,
      output replay_sent,
      input peer_ack_valid,
      input peer_ack,
      input peer_replay_valid,
      input peer_replay_seq,
      input peer_credit_valid,
      input peer_credit_vc,
      input peer_credit_count,
      input owe_rsp,
      input owe_dat
  );

endinterface
