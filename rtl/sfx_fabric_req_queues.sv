// Per-requester request queues with address decode and error completion of bad addresses.
module sfx_fabric_req_queues
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,

    input  logic                      fab_req_in_valid,
    input  fab_req_t                  fab_req_in,
    output logic     [REQUESTERS-1:0] fab_req_in_credit,

    sfx_req_arb_if.port arb,

    // error completions toward the RSP egress
    output logic     err_comp_valid,
    output fab_rsp_t err_comp,
    input  logic     err_comp_ready,

    output logic       unmapped_valid,  // request to an unmapped or local address
    output logic       stray_valid,     // request from a node that is no requester
    output logic       arrival_valid,   // registered request, for the link wake
    output line_addr_t request_addr
);

  localparam int SLOT_W = $clog2(REQ_QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(REQ_QUEUE_DEPTH + 1);

  typedef struct packed {
    fab_req_t req;
    socket_t home;
    logic error;  // unmapped or local address
  } queued_req_t;

  logic decode_hit;
  socket_t decode_home;
  queued_req_t arrival_entry;
  logic [REQUESTERS-1:0] push;
  logic [REQUESTERS-1:0] pop;
  logic [REQUESTERS-1:0] arrival_for;  // the arrival belongs to this requester
  logic [REQUESTERS-1:0] error_head;
  logic [REQUESTERS-1:0] error_pop;
  queued_req_t head[REQUESTERS];
  logic [REQUESTERS-1:0] head_valid;
  logic [REQUESTER_W-1:0] error_pick;
  // occupancy per queue, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] queue_count[REQUESTERS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic error_found;

  // ADDRESS DECODE
  // The request is decoded straight from the port and registered with its
  // home and error flag. The queue write and the arbiter work from that
  // register, because the decode and the queue write together do not fit
  // behind the port budget.
  sfx_addr_decode u_decode (
      .map (cfg.addr_map),
      .addr(fab_req_in.addr),
      .hit (decode_hit),
      .home(decode_home)
  );

  // ARRIVAL REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid <= 1'b0;
    end else begin
      arrival_valid <= fab_req_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fab_req_in_valid) begin
      arrival_entry.req   <= fab_req_in;
      arrival_entry.home  <= decode_home;
      arrival_entry.error <= !decode_hit || decode_home == cfg.socket_id;
    end
  end

  // A request from a node above the requesters has no queue and is dropped.
  assign stray_valid    = arrival_valid && int'(arrival_entry.req.src) >= REQUESTERS;
  assign unmapped_valid = arrival_valid && arrival_entry.error && !stray_valid;
  assign request_addr   = arrival_entry.req.addr;

  // QUEUES
  // A queue that is empty offers the arrival to the arbiter in the cycle it
  // is registered, so the register adds no cycle to a request. The arrival
  // is written to its queue only when it is not taken at once.
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    queued_req_t slots[REQ_QUEUE_DEPTH];
    logic [SLOT_W-1:0] read_slot;
    logic [SLOT_W-1:0] write_slot;
    logic [COUNT_W-1:0] count;
    logic stored_pop;

    assign arrival_for[r] = arrival_valid && rst_n && arrival_entry.req.src == node_t'(r);
    assign stored_pop = pop[r] && count != '0;
    assign push[r] = arrival_for[r] && !(pop[r] && count == '0);
    assign pop[r] = arb.pop[r] || error_pop[r];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_slot  <= '0;
        write_slot <= '0;
        count      <= '0;
      end else begin
        if (push[r]) write_slot <= write_slot + 1'b1;
        if (stored_pop) read_slot <= read_slot + 1'b1;
        count <= count + COUNT_W'(push[r]) - COUNT_W'(stored_pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push[r]) slots[write_slot] <= arrival_entry;
    end

    assign queue_count[r] = count;
    assign head[r]        = count != '0 ? slots[read_slot] : arrival_entry;
    assign head_valid[r]  = count != '0 || arrival_for[r];
    assign error_head[r]  = head_valid[r] && head[r].error;

    assign arb.valid[r]   = head_valid[r] && !head[r].error;
    assign arb.req[r]     = head[r].req;
    assign arb.home[r]    = head[r].home;

    sfx_fabric_credit_return #(
        .INITIAL(REQ_QUEUE_DEPTH)
    ) u_credit (
        .clk       (clk),
        .rst_n     (rst_n),
        .slot_freed(pop[r]),
        .credit    (fab_req_in_credit[r])
    );
  end

  // ERROR COMPLETIONS
  // Requests to an unmapped or local address are answered here and never
  // reach the tracker. The lowest requester with such a head goes first.
  always_comb begin
    error_found = 1'b0;
    error_pick  = '0;
    for (int r = REQUESTERS - 1; r >= 0; r--) begin
      if (error_head[r]) begin
        error_found = 1'b1;
        error_pick  = REQUESTER_W'(r);
      end
    end
  end

  always_comb begin
    error_pop = '0;
    if (error_found && (!err_comp_valid || err_comp_ready)) error_pop[error_pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_comp_valid <= 1'b0;
    end else if (|error_pop) begin
      err_comp_valid <= 1'b1;
    end else if (err_comp_ready) begin
      err_comp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (|error_pop) begin
      err_comp      <= '0;
      err_comp.op   <= FRSP_ERR_COMP;
      err_comp.dst  <= head[error_pick].req.src;
      err_comp.src  <= NODE_BRIDGE;
      err_comp.tag  <= head[error_pick].req.txn;
      err_comp.addr <= head[error_pick].req.addr;
    end
  end

endmodule
