// Small first-in first-out queue in flops.
module sfx_in_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 4,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   push_data,
    input  logic               pop,
    output T                   head,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  T mem[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  assign empty = count == '0;
  assign full  = count == COUNT_W'(DEPTH);
  assign head  = mem[read_ptr];

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= push_data;
    end
  end

endmodule
