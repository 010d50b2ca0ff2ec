// Flit choice, packer, credits, replay buffer and output stage of one link transmitter.
interface sfx_link_tx_if;
  import sfx_pkg::*;
  import sfx_link_tx_pkg::*;

  // FLIT CHOICE
  logic send_beat1;  // second data flit of a line
  logic send_replay;
  logic send_link;  // replay request or power handshake
  logic link_replay;  // the link flit is a replay request
  logic send_data;  // first data flit of a line
  logic send_ctrl;
  logic send_new;  // new sequenced flit
  replay_entry_t new_entry;

  // PACKER
  logic ctrl_ready;  // a control flit may leave
  logic data_ready;  // a line may start
  logic [HDR_VCS-1:0][TAKE_W-1:0] hdr_pop;
  logic dat_pop;
  logic [KIND_FIELD_W-1:0] data_field;
  logic [FLIT_PAYLOAD_W-1:0] data_payload;
  logic [FLIT_PAYLOAD_W-1:0] ctrl_payload;

  // CREDITS
  logic [VCS-1:0][LINK_CREDIT_W-1:0] credit;  // peer receive slots we may use
  logic credit_valid;  // credits are owed and may be returned
  vc_e credit_vc;
  logic [CREDIT_COUNT_W-1:0] credit_count;

  // REPLAY
  logic room_one;  // the replay buffer takes one more flit
  logic room_two;
  logic [SEQ_W-1:0] next_seq;
  logic replay_active;
  logic replay_over;  // the replay would pass the limit
  logic [SEQ_W-1:0] replay_ptr;
  replay_entry_t replay_entry;  // read in the cycle after send_replay

  modport choice(
      output send_beat1,
      output send_replay,
      output send_link,
      output link_replay,
      output send_data,
      output send_ctrl,
      output send_new,
      output new_entry,
      input ctrl_ready,
      input data_ready,
      input data_field,
      input data_payload,
      input ctrl_payload,
      input credit_valid,
      input credit_vc,
      input credit_count,
      input room_one,
      input replay_active,
      input replay_over
  );

  modport pack(
      input send_beat1,
      input send_data,
      input send_ctrl,
      input credit,
      input room_one,
      input room_two,
      output ctrl_ready,
      output data_ready,
      output hdr_pop,
      output dat_pop,
      output data_field,
      output data_payload,
      output ctrl_payload
  );

  modport credits(
      input send_new,
      input hdr_pop,
      input dat_pop,
      output credit,
      output credit_valid,
      output credit_vc,
      output credit_count
  );

  modport replay(
      input send_new,
      input send_replay,
      input new_entry,
      output room_one,
      output room_two,
      output next_seq,
      output replay_active,
      output replay_over,
      output replay_ptr,
      output replay_entry
  );

  modport out(
      input send_new,
      input send_replay,
      input send_link,
      input link_replay,
      input new_entry,
      input replay_entry,
      input next_seq,
      input replay_ptr
  );

endinterface
