// Allocation arbiter over the requester queue heads.
module sfx_out_alloc_arb
  import sfx_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [ REQUESTERS-1:0] request,
    input  logic                   enable,          // room in the entry pool
    input  logic [           15:0] rotate_quantum,
    output logic                   grant_valid,
    output logic [REQUESTER_W-1:0] grant_index,
    output logic [ REQUESTERS-1:0] grant
);

  logic [REQUESTER_W-1:0] pointer;
  logic [15:0] grant_count;
  logic [REQUESTERS-1:0] upper_mask;
  logic [REQUESTERS-1:0] upper;
  logic [REQUESTERS-1:0] upper_first;
  logic [REQUESTERS-1:0] request_first;
  logic [REQUESTERS-1:0] pick;
  logic quantum_done;
  logic compensate;

  // PRIORITY ORDER
  // The requester at the pointer has the highest priority, then pointer+1
  // and so on around the ring. The lowest request at or above the pointer
  // wins, else the lowest request overall. Both one-hot picks come straight
  // from the request vector, so the pop does not wait for an index adder.
  always_comb begin
    for (int i = 0; i < REQUESTERS; i++) begin
      upper_mask[i] = REQUESTER_W'(i) >= pointer;
    end
  end

  assign upper = request & upper_mask;
  assign upper_first = upper & ~(upper - 1'b1);
  assign request_first = request & ~(request - 1'b1);
  assign pick = (|upper) ? upper_first : request_first;

  assign grant_valid = enable && |request;
  assign grant = enable ? pick : '0;

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < REQUESTERS; i++) begin
      if (pick[i]) grant_index = grant_index | REQUESTER_W'(i);
    end
  end

  // ROTATION
  // Rotating priority with compensation, after the rotation compensation
  // rule of the thesis The Microcode Level Timeslicing Processor Architecture
  // (section 5.2). The pointer advances by one position at the end of a
  // cycle in which either of these holds:
  //   - the grant count reaches rotate_quantum, and the count restarts;
  //   - the requester at the pointer has no request (compensation).
  // When both hold in one cycle the pointer still moves by one position. A
  // quantum of zero is taken as one. At most one grant is made per cycle.
  assign quantum_done = grant_valid && (grant_count + 16'd1 >= rotate_quantum);
  assign compensate   = !request[pointer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer     <= '0;
      grant_count <= '0;
    end else begin
      if (quantum_done || compensate) pointer <= pointer + 1'b1;
      if (quantum_done) grant_count <= '0;
      else if (grant_valid) grant_count <= grant_count + 16'd1;
    end
  end

endmodule
