// FIFO whose storage sits in a 1R1W RAM, with a three-entry output stage.
module sfx_fabric_ram_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 16,
    parameter int RAM_W = 64,  // low bits of T kept in the RAM, the rest in flops
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input T     push_data,

    output logic out_valid,
    output T     out_data,
    input  logic out_ready
);

  localparam int WIDTH = $bits(T);
  localparam int SIDE_W = WIDTH - RAM_W;
  localparam int PTR_W = $clog2(DEPTH);
  // The read decision counts the read in flight but not this cycle's pop, so
  // two output slots pass only two beats in three cycles. Three keep one beat
  // per cycle without a path from out_ready to the RAM read enable.
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;  // written to the RAM and not yet read
  logic [WIDTH-1:0] push_bits;
  logic [SIDE_W-1:0] side[DEPTH];
  logic [SIDE_W-1:0] side_q;
  logic [RAM_W-1:0] ram_rdata;
  logic read;
  logic read_q;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_empty;
  T read_data;

  assign push_bits = push_data;

  // STORAGE
  sfx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .wen  (push),
      .waddr(write_ptr),
      .wdata(push_bits[RAM_W-1:0]),
      .ren  (read),
      .raddr(read_ptr),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (push) side[write_ptr] <= push_bits[WIDTH-1:RAM_W];
    if (read) side_q <= side[read_ptr];
  end

  // POINTERS
  // A slot is read only after the cycle that wrote it, so the RAM never sees
  // a read of the address being written.
  assign read = stored != '0 && (out_count + OUT_COUNT_W'(read_q)) < OUT_COUNT_W'(OUT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      read_q    <= 1'b0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (read) read_ptr <= read_ptr + 1'b1;
      stored <= stored + COUNT_W'(push) - COUNT_W'(read);
      read_q <= read;
    end
  end

  // OUTPUT STAGE
  assign read_data = T'({side_q, ram_rdata});

  sfx_fabric_fifo #(
      .T    (T),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_q),
      .push_data(read_data),
      .pop      (out_valid && out_ready),
      .head     (out_data),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign out_valid = !out_empty;

endmodule
