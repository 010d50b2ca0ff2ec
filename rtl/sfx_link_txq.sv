// Transmit queue in flops with one push and several pops a cycle.
module sfx_link_txq #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    parameter  int POPS    = 3,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int POP_W   = $clog2(POPS + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          push_valid,
    input  logic [  WIDTH-1:0]            push_data,
    output logic                          push_ready,
    input  logic [  POP_W-1:0]            pop_count,
    output logic [COUNT_W-1:0]            count,
    output logic [   POPS-1:0][WIDTH-1:0] head
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic push;

  // No transfer is taken while the queue is in reset.
  assign push_ready = rst_n && count < COUNT_W'(DEPTH);
  assign push = push_valid && push_ready;

  // HEADS
  always_comb begin
    for (int i = 0; i < POPS; i++) begin
      head[i] = mem[read_ptr+PTR_W'(i)];
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      read_ptr  <= read_ptr + PTR_W'(pop_count);
      write_ptr <= write_ptr + PTR_W'(push);
      count     <= count + COUNT_W'(push) - COUNT_W'(pop_count);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= push_data;
    end
  end

endmodule
