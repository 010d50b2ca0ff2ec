// Original and mutated aging blocks side by side on the same inputs.
module sfx_filter_aging_miter
  import sfx_pkg::*;
#(
    parameter  int SETS  = FILTER_SETS,
    localparam int SET_W = $clog2(SETS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ready,
    input logic             commit,
    input logic             age_request,
    input logic [SET_W-1:0] s2_set,
    input logic             array_busy,
    input logic             acc_write,
    input logic [SET_W-1:0] acc_set,
    input logic             queue_busy
);

  logic             gold_read;
  logic             gold_write;
  logic [SET_W-1:0] gold_set;
  logic             gate_read;
  logic             gate_write;
  logic [SET_W-1:0] gate_set;

  sfx_filter_aging_gold #(
      .SETS(SETS)
  ) gold (
      .clk,
      .rst_n,
      .ready,
      .commit,
      .age_request,
      .s2_set,
      .array_busy,
      .acc_write,
      .acc_set,
      .queue_busy,
      .age_read (gold_read),
      .age_write(gold_write),
      .age_set_q(gold_set)
  );

  sfx_filter_aging_gate #(
      .SETS(SETS)
  ) gate (
      .clk,
      .rst_n,
      .ready,
      .commit,
      .age_request,
      .s2_set,
      .array_busy,
      .acc_write,
      .acc_set,
      .queue_busy,
      .age_read (gate_read),
      .age_write(gate_write),
      .age_set_q(gate_set)
  );

  // RESET IN THE FIRST CYCLE
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // Both copies power up in one common arbitrary state. The reset is
  // synchronous and age_set_q has none, so it can load in the reset cycle
  // under the state that reset is about to clear. Unequal power-up states
  // would leave unequal sets that fail the output check, although nothing
  // reads the set before it is loaded again.
  always_comb begin
    if (first) begin
      assume (!rst_n);
      assume (gold.age_state_q == gate.age_state_q);
      assume (gold.age_abandon_q == gate.age_abandon_q);
      assume (gold.age_set_q == gate.age_set_q);
    end
  end

  // OUTPUTS
  always_comb begin
    assert (gold_read == gate_read);
    assert (gold_write == gate_write);
    assert (gold_set == gate_set);
  end

  // INDUCTION INVARIANTS
  // The abandon flags may differ only where no output reads them. The states
  // are compared by value because the enum is not visible through the hierarchy.
  localparam logic [1:0] AGE_READ1 = 2'd2;
  localparam logic [1:0] AGE_READ2 = 2'd3;

  always_comb begin
    assert (gold.age_state_q == gate.age_state_q);
    if (gold.age_state_q == AGE_READ1 || gold.age_state_q == AGE_READ2) begin
      assert (gold.age_abandon_q == gate.age_abandon_q);
    end
  end

endmodule
