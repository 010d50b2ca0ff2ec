// Receive hold queue: link messages wait here while the link switch serves another link.
module sfx_link_rx_hold #(
    parameter type T = logic,
    parameter int DEPTH = 64,  // the link credits of the class
    parameter int RAM_W = 64,  // low bits of T kept in the RAM
    localparam int HELD_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input T     in_data,

    output logic out_valid,
    output T     out_data,
    input  logic out_ready,

    output logic taken,  // a message left, so its credit is owed to the peer
    output logic busy
);

  logic direct;  // nothing waits, so an arrival is offered at once
  logic push;
  logic queue_valid;
  T queue_data;
  logic queue_ready;
  logic queue_pop;
  logic [HELD_W-1:0] held;  // messages in the queue

  // An arrival that the switch does not take at once joins the queue, and
  // everything after it follows through the queue, so order is kept. The
  // credit comes back only when a message leaves, and the peer's credits
  // bound the queue.
  assign direct = held == '0;
  assign push = in_valid && !(direct && out_ready);
  assign queue_ready = !direct && out_ready;
  assign queue_pop = queue_valid && queue_ready;

  sfx_fabric_ram_fifo #(
      .T    (T),
      .DEPTH(DEPTH),
      .RAM_W(RAM_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(in_data),
      .out_valid(queue_valid),
      .out_data (queue_data),
      .out_ready(queue_ready)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(push) - HELD_W'(queue_pop);
    end
  end

  assign out_valid = direct ? in_valid : queue_valid;
  assign out_data  = direct ? in_data : queue_data;
  assign taken     = out_valid && out_ready;
  assign busy      = !direct;

endmodule
