// Simulation model of the ASAP7 fakeram7_2048x39 one-port macro.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int DEPTH = 2048;
  localparam int WIDTH = 39;

  logic [WIDTH-1:0] mem[DEPTH];

  // rd_out is only defined after a read, so a wrapper that relies on the
  // output holding across write or idle cycles sees X.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
