// Export snoop and eviction data buffers with the fabric data send engine.
module sfx_export_data
  import sfx_pkg::*;
#(
    parameter int LINE_INDEX_W = 6,  // {foreign snoop, index}
    parameter int OWNER_W = 7  // context that asked for the send
) (
    input logic clk,
    input logic rst_n,

    // WRITES FROM THE LINK
    input logic                     write_valid,
    input logic  [LINE_INDEX_W-1:0] write_line,
    input logic                     write_beat,
    input beat_t                    write_data,

    // SEND JOBS
    input  logic                                job_valid,
    output logic                                job_ready,
    input  logic             [LINE_INDEX_W-1:0] job_line,
    input  logic             [     OWNER_W-1:0] job_owner,
    input  fab_dat_t                            job_header,  // data field ignored
    output logic                                done_valid,
    output logic             [     OWNER_W-1:0] done_owner,
           sfx_stream_if.src                    fab_dat_out
);

  localparam int ROWS = 2 ** (LINE_INDEX_W + 1);
  localparam int ROW_W = LINE_INDEX_W + 1;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    fab_dat_t beat;
    logic last;
    logic [OWNER_W-1:0] owner;
  } out_t;

  // ---------------------------------------------------------------------------
  // BUFFER
  // ---------------------------------------------------------------------------
  logic              ren;
  logic  [ROW_W-1:0] raddr;
  beat_t             rdata;

  sfx_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(BEAT_W)
  ) u_buffer (
      .clk  (clk),
      .wen  (write_valid),
      .waddr({write_line, write_beat}),
      .wdata(write_data),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // SEND ENGINE
  // ---------------------------------------------------------------------------
  logic                        busy_q;
  logic     [LINE_INDEX_W-1:0] line_q;
  logic     [     OWNER_W-1:0] owner_q;
  fab_dat_t                    header_q;
  logic                        beat_q;
  logic                        inflight_q;
  out_t                        inflight_entry_q;
  logic                        cancel;
  logic                        room;
  logic                        push;
  out_t                        push_entry;
  out_t                        head;
  logic                        out_empty;
  logic     [ OUT_COUNT_W-1:0] out_count;

  assign room      = (out_count + OUT_COUNT_W'(inflight_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign cancel    = busy_q && header_q.op == FDAT_WB_CANCEL;
  assign ren       = busy_q && room && !cancel;
  assign raddr     = {line_q, beat_q};
  assign job_ready = rst_n && !busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      beat_q     <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= ren;
      if (ren) begin
        beat_q <= !beat_q;
      end
      if (job_valid && job_ready) begin
        busy_q <= 1'b1;
      end else if ((ren && beat_q) || (cancel && room)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      line_q   <= job_line;
      owner_q  <= job_owner;
      header_q <= job_header;
    end
    if (ren) begin
      inflight_entry_q.beat      <= header_q;
      inflight_entry_q.beat.beat <= beat_q;
      inflight_entry_q.beat.data <= '0;
      inflight_entry_q.last      <= beat_q;
      inflight_entry_q.owner     <= owner_q;
    end
  end

  always_comb begin
    push = inflight_q;
    push_entry = inflight_entry_q;
    push_entry.beat.data = rdata;
    if (cancel && room) begin
      push                 = 1'b1;
      push_entry.beat      = header_q;
      push_entry.beat.beat = 1'b0;
      push_entry.beat.data = '0;
      push_entry.last      = 1'b1;
      push_entry.owner     = owner_q;
    end
  end

  // queue status outputs that are not needed here stay open
  /* verilator lint_off PINCONNECTEMPTY */
  sfx_in_fifo #(
      .T    (out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .pop      (fab_dat_out.valid && fab_dat_out.ready),
      .head     (head),
      .empty    (out_empty),
      .full     (),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fab_dat_out.valid = !out_empty;
  assign fab_dat_out.data  = head.beat;
  assign done_valid        = fab_dat_out.valid && fab_dat_out.ready && head.last;
  assign done_owner        = head.owner;

endmodule
