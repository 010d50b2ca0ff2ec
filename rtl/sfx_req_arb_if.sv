// Head requests of the per-requester queues, seen at once by the allocation arbiter.
interface sfx_req_arb_if (
    input logic clk,
    input logic rst_n
);
  import sfx_pkg::*;

  logic [REQUESTERS-1:0] valid;
  fab_req_t req[REQUESTERS];
  socket_t home[REQUESTERS];  // decoded home socket
  logic [REQUESTERS-1:0] pop;  // head taken by the arbiter

  modport port(output valid, output req, output home, input pop);
  modport arbiter(input valid, input req, input home, output pop);

endinterface
