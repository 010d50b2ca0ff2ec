// Round-robin egress arbiter of one fabric class with a registered output.
module sfx_fabric_egress #(
    parameter type T = logic,
    parameter int SOURCES = 3,
    localparam int INDEX_W = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [SOURCES-1:0] valid,
    input  T                   data     [SOURCES],
    input  logic [SOURCES-1:0] allow,               // class credit available for the source
    output logic [SOURCES-1:0] ready,
    output logic               out_valid,
    output T                   out_data
);

  logic [INDEX_W-1:0] last;
  logic [SOURCES-1:0] eligible;
  logic found;
  logic [INDEX_W-1:0] pick;

  assign eligible = valid & allow;

  // ROUND ROBIN FROM THE SOURCE AFTER THE LAST GRANT
  always_comb begin
    int index;
    found = 1'b0;
    pick  = '0;
    for (int i = SOURCES; i >= 1; i--) begin
      index = int'(last) + i;
      if (index >= SOURCES) index = index - SOURCES;
      if (eligible[index]) begin
        found = 1'b1;
        pick  = INDEX_W'(index);
      end
    end
  end

  always_comb begin
    ready = '0;
    if (found && rst_n) ready[pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last      <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= found;
      if (found) last <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (found) out_data <= data[pick];
  end

endmodule
