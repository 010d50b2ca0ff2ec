// Random traffic against one sfx_ram_1r1w shape, checked against a plain array.
module tb_wrap_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors,
    output int unsigned reads
);

  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  logic              written        [DEPTH];
  logic [ WIDTH-1:0] model          [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expected_valid;

  sfx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    wen = 1'b0;
    ren = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expected_valid = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
  end

  // CHECK, MODEL, NEXT OPERATION
  always @(posedge clk) begin
    logic [ADDR_W-1:0] next_waddr;
    logic [ADDR_W-1:0] next_raddr;

    if (expected_valid && rdata !== expected) begin
      errors <= errors + 1;
      $display("%m: rdata %h, expected %h", rdata, expected);
    end

    if (ren) begin
      // Rows never written hold unknown data and are not checked.
      expected <= model[raddr];
      expected_valid <= written[raddr];
      reads <= reads + (written[raddr] ? 1 : 0);
    end
    if (wen) begin
      model[waddr]   <= wdata;
      written[waddr] <= 1'b1;
    end

    // Reads favour the row written last cycle, never the row written now.
    next_waddr = ADDR_W'($urandom_range(DEPTH - 1));
    next_raddr = $urandom_range(1) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
    wen   <= run && $urandom_range(99) < 50;
    ren   <= run && $urandom_range(99) < 50 && next_raddr != next_waddr;
    waddr <= next_waddr;
    raddr <= next_raddr;
    wdata <= random_word();
  end

endmodule
