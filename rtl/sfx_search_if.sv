// Line search into another unit's CAM, answered in the next cycle.
interface sfx_search_if (
    input logic clk,
    input logic rst_n
);
  import sfx_pkg::*;

  logic req_valid;
  line_addr_t req_addr;
  logic req_take;  // claim what was found (a crossing snoop takes writeback data)
  search_hand_e req_hand;  // when claimed data leaves, or the release of held data
  socket_t req_socket;  // where taken data goes
  tag_t req_tag;  // context that taken data goes to
  logic [1:0] req_meta;  // data_meta_e of taken data

  logic rsp_valid;
  logic rsp_hit;
  logic [ENTRY_W-1:0] rsp_index;
  tag_t rsp_tag;  // context that was hit, to park behind or to name in a command
  search_state_e rsp_state;

  // a context of the responder retired, waking what parked behind it
  logic release_valid;
  tag_t release_tag;

  modport requester(
      output req_valid, output req_addr, output req_take, output req_hand, output req_socket,
      output req_tag, output req_meta,
      input rsp_valid, input rsp_hit, input rsp_index, input rsp_tag, input rsp_state,
      input release_valid, input release_tag
  );

  modport responder(
      input req_valid, input req_addr, input req_take, input req_hand, input req_socket,
      input req_tag, input req_meta,
      output rsp_valid, output rsp_hit, output rsp_index, output rsp_tag, output rsp_state,
      output release_valid, output release_tag
  );

endinterface
