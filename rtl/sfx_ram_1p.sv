// One-port synchronous RAM: flops up to 4,096 bits, ASAP7 fakeram7 macros above.
module sfx_ram_1p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int BITS = DEPTH * WIDTH;
  localparam int FLOP_LIMIT = 4096;  // largest array the flow accepts as flops

  // macro shapes
  localparam int M2048_DEPTH = 2048;
  localparam int M2048_WIDTH = 39;
  localparam int M64_DEPTH = 64;
  localparam int M64_WIDTH = 256;

  if (BITS <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else if (DEPTH == M2048_DEPTH || DEPTH == M64_DEPTH) begin : g_macro

    localparam int MACRO_WIDTH = (DEPTH == M2048_DEPTH) ? M2048_WIDTH : M64_WIDTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] macro_rdata;
    logic                read_q;  // macro output valid this cycle
    logic [   WIDTH-1:0] hold_q;

    assign wdata_padded = PADDED_W'(wdata);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (DEPTH == M2048_DEPTH) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The macro output is defined only in the cycle after a read, so the
    // wrapper keeps its own copy to hold rdata until the next read.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata[WIDTH-1:0];
      end
    end

    assign rdata = read_q ? macro_rdata[WIDTH-1:0] : hold_q;

  end else begin : g_unsupported

`ifndef SYNTHESIS
    initial begin
      $fatal(1, "sfx_ram_1p: no macro mapping for %0d x %0d", DEPTH, WIDTH);
    end
`endif

  end

endmodule
