// Ingress credit return: initial credits after reset, then one pulse per freed slot.
module sfx_fabric_credit_return #(
    parameter  int INITIAL = 16,
    localparam int OWED_W  = $clog2(INITIAL + 2)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic slot_freed,
    output logic credit
);

  logic [OWED_W-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed   <= OWED_W'(INITIAL);
      credit <= 1'b0;
    end else begin
      credit <= owed != '0;
      owed   <= owed - OWED_W'(owed != '0) + OWED_W'(slot_freed);
    end
  end

endmodule
