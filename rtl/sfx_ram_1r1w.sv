// 1R1W synchronous RAM: flops up to 4,096 bits, ASAP7 fakeregfile macros above.
module sfx_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int BITS = DEPTH * WIDTH;
  localparam int FLOP_LIMIT = 4096;  // largest array the flow accepts as flops

  // macro shapes, both 64 bits wide
  localparam int MACRO_WIDTH = 64;
  localparam int M64_DEPTH = 64;
  localparam int M128_DEPTH = 128;

  if (BITS <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= mem[raddr];
      end
    end

  end else if (DEPTH == M64_DEPTH || DEPTH == M128_DEPTH) begin : g_macro

    // Widths that are not a multiple of 64 are padded: the 304-bit replay
    // buffer takes five tiles and leaves 16 bits of the last one unused.
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [   PADDED_W-1:0] wdata_padded;
    logic [   PADDED_W-1:0] macro_rdata;
    logic [MACRO_WIDTH-1:0] write_mask;
    logic                   read_q;  // macro output valid this cycle
    logic [      WIDTH-1:0] hold_q;

    assign wdata_padded = PADDED_W'(wdata);
    assign write_mask   = '1;

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (DEPTH == M64_DEPTH) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (write_mask),
            .rclk     (clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(macro_rdata[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (write_mask),
            .rclk     (clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(macro_rdata[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The macro output is defined only in the cycle after a read, so the
    // wrapper keeps its own copy to hold rdata until the next read.
    always_ff @(posedge clk) begin
      read_q <= ren;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata[WIDTH-1:0];
      end
    end

    assign rdata = read_q ? macro_rdata[WIDTH-1:0] : hold_q;

  end else begin : g_unsupported

    // An elaboration error stops synthesis as well as simulation, where a
    // run-time check would leave rdata undriven in the netlist.
    $error("sfx_ram_1r1w: no macro mapping for %0d x %0d", DEPTH, WIDTH);

  end

endmodule
