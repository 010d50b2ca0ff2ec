// Transaction records of the outbound tracker testbench.
package tb_out_tracker_pkg;
  import sfx_pkg::*;

  // one fabric request as the model sees it
  class txn_c;
    int id;
    int requester;
    int txn;
    fab_req_op_e op;
    line_addr_t addr;
    bit port_error;  // unmapped or local, answered by the port
    int issue_cycle;
    int done_cycle = -1;
    int complete_cycle = -1;  // last data beat, error completion or WbGo at the requester
    int home_data_cycle = -1;  // last data beat sent by the home

    // arrival and activation at the tracker
    bit arrived;
    bit active;
    bit ended;
    int entry = -1;  // outbound entry named by the link request or the data

    // read
    bit link_issued;
    bit home_replied;
    bit home_error;  // LRSP_ERR_COMP
    int error_taken_cycle = -1;  // the tracker took the LRSP_ERR_COMP
    int error_sent_cycle = -1;  // the tracker handed its FRSP_ERR_COMP to the port
    bit home_poison;  // data flits with GRANT_ERR
    grant_e grant;
    beat_t data[2];
    bit [1:0] beats_seen;
    bit delivered_error;
    bit compack_sent;
    bit compack_forwarded;
    bit link_offered;  // read request seen valid on the link request port
    bit [1:0] port_beats_seen;  // beats the tracker handed to the fabric port
    int drain_cycle = -1;  // last poisoned beat of a drained read left the tracker

    // writeback
    bit wb_go;
    bit wb_cancel;
    bit wb_data_sent;
    beat_t wb_data[2];
    bit wb_req_seen;
    bit pulled;
    int pull_cycle = -1;
    int pull_index = -1;
    bit taken;
    int take_cycle = -1;
    int comp_cycle = -1;
    bit [1:0] pull_beats_seen;
    bit [1:0] snoop_beats_seen;
    socket_t snoop_socket;
    tag_t snoop_tag;
    logic [1:0] snoop_meta;
  endclass

  // message that a model sends after a delay
  class link_item_c;
    int due;
    link_msg_t msg;
    link_dat_t dat;
    txn_c owner;
  endclass

  class fab_item_c;
    int due;
    bit is_dat;
    bit stray;  // matches no context, must be dropped and logged
    fab_rsp_t rsp;
    fab_dat_t dat;
    txn_c owner;
  endclass

  function automatic beat_t make_beat(line_addr_t addr, int version, int beat);
    beat_t value;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      value[w*32+:32] = 32'(addr) * 32'h9E37_79B9 ^ 32'(version * 131 + beat * 17 + w);
    end
    return value;
  endfunction

endpackage
