// Random traffic against one sfx_ram_1p shape, checked against a plain array.
module tb_wrap_ram_1p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors,
    output int unsigned reads
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic              written         [DEPTH];
  logic [ WIDTH-1:0] model           [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expected_valid;
  logic [ADDR_W-1:0] last_write_addr;

  sfx_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected_valid = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    last_write_addr = '0;
  end

  // CHECK, MODEL, NEXT OPERATION
  always @(posedge clk) begin
    int unsigned pick;

    if (expected_valid && rdata !== expected) begin
      errors <= errors + 1;
      $display("%m: rdata %h, expected %h", rdata, expected);
    end

    if (en && !we) begin
      // Rows never written hold unknown data and are not checked.
      expected <= model[addr];
      expected_valid <= written[addr];
      reads <= reads + (written[addr] ? 1 : 0);
    end
    if (en && we) begin
      model[addr] <= wdata;
      written[addr] <= 1'b1;
      last_write_addr <= addr;
    end

    pick = $urandom_range(99);
    en <= run && pick < 70;
    we <= pick < 30;
    wdata <= random_word();
    // Half of the accesses go to the last written row to cover write then read.
    addr <= $urandom_range(1) ? last_write_addr : ADDR_W'($urandom_range(DEPTH - 1));
  end

endmodule
