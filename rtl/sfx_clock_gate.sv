// Integrated clock gate: the ASAP7 ICG cell in synthesis, a latch model in simulation.
module sfx_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  logic enable_latched;

  // TRANSPARENT WHILE CLK IS LOW
  always_latch begin
    if (!clk) begin
      enable_latched = en || test_en;
    end
  end

  assign gclk = clk && enable_latched;

`endif

endmodule
