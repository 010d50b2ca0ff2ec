// Constants and the replay buffer word shared by the parts of the link transmitter.
package sfx_link_tx_pkg;
  import sfx_pkg::*;

  localparam int HDR_VCS = 3;  // VC_REQ, VC_SNP, VC_RSP share control flits
  localparam int TAKE_W = 2;  // headers one VC puts into a flit, 0 to 3

  // flit fields kept for a resend, which rebuilds ack and crc
  typedef struct packed {
    logic is_data;
    vc_e credit_vc;
    logic [CREDIT_COUNT_W-1:0] credit_count;
    logic [KIND_FIELD_W-1:0] kind_field;
    logic [FLIT_PAYLOAD_W-1:0] payload;
  } replay_entry_t;

  localparam int REPLAY_W = $bits(replay_entry_t);

endpackage
