// Sharer filter NRU aging: clears the nru bits of a set whose unpinned ways are all recently used.
module sfx_filter_aging
  import sfx_pkg::*;
#(
    parameter  int SETS  = FILTER_SETS,
    localparam int SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic ready,  // reset sweep finished

    // REQUEST FROM THE SELECT STAGE
    input logic             commit,
    input logic             age_request,
    input logic [SET_W-1:0] s2_set,

    // ARRAY USE
    input  logic             array_busy,  // a client read holds the RAM
    input  logic             acc_write,
    input  logic [SET_W-1:0] acc_set,
    input  logic             queue_busy,  // the write queue holds an entry
    output logic             age_read,
    output logic             age_write,
    output logic [SET_W-1:0] age_set_q
);

  typedef enum logic [1:0] {
    AGE_IDLE    = 2'd0,
    AGE_PENDING = 2'd1,
    AGE_READ1   = 2'd2,
    AGE_READ2   = 2'd3
  } age_state_e;

  // When a reservation finds every unpinned way valid with nru set, the set
  // is queued here. It is read in an idle cycle and written back two cycles
  // later with nru cleared in its unpinned valid ways, if that cycle is idle
  // too and the write queue is empty. A write to the set accepted in between
  // abandons the write-back and the read is retried. One set is held and
  // further requests are dropped meanwhile.
  age_state_e age_state_q;
  logic       age_abandon_q;

  assign age_read  = age_state_q == AGE_PENDING && ready && !array_busy && !queue_busy;
  assign age_write = age_state_q == AGE_READ2 && !array_busy && !queue_busy && !age_abandon_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_state_q   <= AGE_IDLE;
      age_abandon_q <= 1'b0;
    end else begin
      unique case (age_state_q)
        AGE_IDLE: begin
          if (commit && age_request) begin
            age_state_q <= AGE_PENDING;
          end
        end
        AGE_PENDING: begin
          if (age_read) begin
            age_state_q   <= AGE_READ1;
            age_abandon_q <= 1'b0;
          end
        end
        AGE_READ1: begin
          age_state_q <= AGE_READ2;
          if (acc_write && acc_set == age_set_q) begin
            age_abandon_q <= 1'b1;
          end
        end
        AGE_READ2: begin
          age_state_q <= age_write ? AGE_IDLE : AGE_PENDING;
        end
        default: begin
          age_state_q <= AGE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (age_state_q == AGE_IDLE && commit && age_request) begin
      age_set_q <= s2_set;
    end
  end

endmodule
