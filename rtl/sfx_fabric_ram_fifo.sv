// FIFO whose storage sits in a 1R1W RAM, with a three-entry output stage.
module sfx_fabric_ram_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 16,
    parameter int RAM_W = 64,  // low bits of T kept in the RAM below the flop limit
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
  localparam int PTR_W = $clog2(DEPTH);

  // A FIFO above the flop limit of the RAM wrapper keeps whole entries in
  // the RAM, which the wrapper then maps to a macro of 64 or 128 rows.
  localparam int FLOP_LIMIT = 4096;
  localparam bit WHOLE = DEPTH * WIDTH > FLOP_LIMIT && DEPTH <= 128;
  localparam int STORE_W = WHOLE ? WIDTH : RAM_W;  // bits of T in the RAM
  localparam int SIDE_W = WIDTH - STORE_W;
  localparam int RAM_DEPTH = !WHOLE ? DEPTH : (DEPTH <= 64) ? 64 : 128;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  // The read decision counts the read in flight but not this cycle's pop, so
  // two output slots pass only two beats in three cycles. Three keep one beat
  // per cycle without a path from out_ready to the RAM read enable.
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;  // written to the RAM and not yet read
  logic [WIDTH-1:0] push_bits;
  logic [WIDTH-1:0] read_bits;
  logic [STORE_W-1:0] ram_rdata;
  logic read;
  logic read_q;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_empty;
  logic bypass;  // the push goes straight to the output stage
  logic ram_push;
  logic out_push;
  T read_data;
  T out_push_data;

  assign push_bits = push_data;

  // STORAGE
  sfx_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(STORE_W)
  ) u_ram (
      .clk  (clk),
      .wen  (ram_push),
      .waddr(RAM_ADDR_W'(write_ptr)),
      .wdata(push_bits[STORE_W-1:0]),
      .ren  (read),
      .raddr(RAM_ADDR_W'(read_ptr)),
      .rdata(ram_rdata)
  );

  if (SIDE_W > 0) begin : g_side
    logic [SIDE_W-1:0] side[DEPTH];
    logic [SIDE_W-1:0] side_q;

    always_ff @(posedge clk) begin
      if (ram_push) side[write_ptr] <= push_bits[WIDTH-1:STORE_W];
      if (read) side_q <= side[read_ptr];
    end

    assign read_bits = {side_q, ram_rdata};
  end else begin : g_whole
    assign read_bits = ram_rdata;
  end

  // BYPASS
  // A push that finds the RAM empty and no read in flight goes straight to
  // the output stage, which saves the RAM write and read cycles. Every older
  // entry is then in the output stage, so order is kept.
  assign bypass = stored == '0 && !read_q && out_count < OUT_COUNT_W'(OUT_DEPTH);
  assign ram_push = push && !bypass;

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
      if (ram_push) write_ptr <= write_ptr + 1'b1;
      if (read) read_ptr <= read_ptr + 1'b1;
      stored <= stored + COUNT_W'(ram_push) - COUNT_W'(read);
      read_q <= read;
    end
  end

  // OUTPUT STAGE
  assign read_data = T'(read_bits);
  assign out_push = read_q || (push && bypass);
  assign out_push_data = read_q ? read_data : push_data;

  sfx_fabric_fifo #(
      .T    (T),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_push_data),
      .pop      (out_valid && out_ready),
      .head     (out_data),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign out_valid = !out_empty;

endmodule
