// Small flop FIFO with registered occupancy.
module sfx_fabric_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   push_data,
    input  logic               pop,
    output T                   head,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T slots[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  assign empty = (count == '0);
  assign head  = slots[read_ptr];

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= advance(write_ptr);
      if (pop) read_ptr <= advance(read_ptr);
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // STORAGE
  // Data slots are not reset because the occupancy count qualifies them.
  always_ff @(posedge clk) begin
    if (push) slots[write_ptr] <= push_data;
  end

endmodule
