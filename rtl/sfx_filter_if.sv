// Request and response ports of one sharer filter client.
interface sfx_filter_if (
    input logic clk,
    input logic rst_n
);
  import sfx_pkg::*;

  // REQUEST
  logic req_valid;
  logic req_ready;
  filter_op_e req_op;
  line_addr_t req_addr;
  logic [FILTER_WAY_W-1:0] req_way;  // FOP_WRITE
  filter_entry_t req_entry;  // FOP_WRITE
  logic [PIN_W-1:0] req_pin;  // slot pinned by a lookup, released by a write

  // PIN MOVE, no array access
  logic move_valid;
  logic move_ready;
  line_addr_t move_addr;  // logged with a refused move
  logic [PIN_W-1:0] move_pin;
  logic [PIN_W-1:0] move_pin_to;

  // RESPONSE, three cycles after an accepted lookup or check
  logic rsp_valid;
  logic [PIN_W-1:0] rsp_pin;
  logic rsp_hit;  // line found, way pinned
  logic rsp_reserved;  // miss, victim way reserved and pinned for the line
  logic rsp_all_pinned;  // miss and every way of the set pinned, retry later
  logic rsp_evicting;  // the line sits in a way reserved for another line
  logic [FILTER_WAY_W-1:0] rsp_way;
  filter_entry_t rsp_entry;  // hit entry, or the cleared entry of a reserved way
  logic rsp_victim_valid;  // a valid line was displaced from the reserved way
  line_addr_t rsp_victim_addr;
  filter_entry_t rsp_victim_entry;

  modport client(
      output req_valid, output req_op, output req_addr, output req_way, output req_entry,
      output req_pin,
      input req_ready,
      output move_valid, output move_addr, output move_pin, output move_pin_to,
      input move_ready,
      input rsp_valid, input rsp_pin, input rsp_hit, input rsp_reserved, input rsp_all_pinned,
      input rsp_evicting, input rsp_way, input rsp_entry,
      input rsp_victim_valid, input rsp_victim_addr, input rsp_victim_entry
  );

  modport server(
      input req_valid, input req_op, input req_addr, input req_way, input req_entry,
      input req_pin,
      output req_ready,
      input move_valid, input move_addr, input move_pin, input move_pin_to,
      output move_ready,
      output rsp_valid, output rsp_pin, output rsp_hit, output rsp_reserved, output rsp_all_pinned,
      output rsp_evicting, output rsp_way, output rsp_entry,
      output rsp_victim_valid, output rsp_victim_addr, output rsp_victim_entry
  );

endinterface
