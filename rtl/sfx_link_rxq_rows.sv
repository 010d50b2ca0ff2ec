// Receive queue that keeps the headers of one flit in one row of a single RAM.
module sfx_link_rxq_rows #(
    parameter  int WIDTH     = 8,
    parameter  int DEPTH     = 64,                  // rows, one per header the credits allow
    parameter  int WRITES    = 3,
    parameter  int COUNT_W   = $clog2(DEPTH + 1),
    localparam int PTR_W     = $clog2(DEPTH) + 1,   // wraps at twice the depth
    localparam int ROW_W     = $clog2(DEPTH),
    localparam int SLOT_W    = $clog2(WRITES + 1),
    localparam int OUT_DEPTH = 8,
    localparam int OUT_PTR_W = 3,
    localparam int OUT_CNT_W = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ WRITES-1:0]            write_valid,
    input  logic [ WRITES-1:0][WIDTH-1:0] write_data,
    output logic                          out_valid,
    output logic [  WIDTH-1:0]            out_data,
    input  logic                          out_ready,
    output logic [COUNT_W-1:0]            occupancy
);

  // A flit writes all its headers of this VC as one row, so one write port
  // takes up to three headers a cycle. A row is read whole and unloaded into
  // the output buffer, which is deep enough for a row to arrive while the
  // previous one drains.
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] stored_rows;
  logic [COUNT_W-1:0] stored;  // headers in the RAM
  logic [SLOT_W-1:0] row_used[DEPTH];
  logic [SLOT_W-1:0] write_total;
  logic [SLOT_W-1:0] write_offset[WRITES];
  logic [WRITES-1:0][WIDTH-1:0] row_wdata;
  logic [WRITES-1:0][WIDTH-1:0] row_rdata;
  logic ram_wen;

  logic bypass;  // writes go straight to the output buffer
  logic forward;  // the first write is offered in its own cycle
  logic forward_taken;
  logic [WIDTH-1:0] first_data;
  logic issue;
  logic [SLOT_W-1:0] issue_used;
  logic [SLOT_W-1:0] inflight;  // headers of the row being read

  logic [WIDTH-1:0] out_buffer[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_write;
  logic [OUT_PTR_W-1:0] out_read;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_pop;
  logic [OUT_CNT_W-1:0] out_push;

  // ROW PACKING
  always_comb begin
    write_total = '0;
    row_wdata   = '0;
    for (int i = 0; i < WRITES; i++) begin
      write_offset[i] = write_total;
      if (write_valid[i]) begin
        row_wdata[write_total] = write_data[i];
      end
      write_total = write_total + SLOT_W'(write_valid[i]);
    end
  end

  // An empty queue skips the RAM, which saves the write and the read cycle.
  // Every older header is then in the output buffer, so order is kept.
  assign bypass = stored_rows == '0 && inflight == '0 &&
      (out_count + OUT_CNT_W'(write_total)) <= OUT_CNT_W'(OUT_DEPTH);
  assign ram_wen = !bypass && write_total != '0;

  // READ ISSUE
  // Only rows written in earlier cycles are read, and the output buffer has
  // room for every header in flight, so the decision uses registers alone.
  assign stored_rows = write_ptr - read_ptr;
  assign issue_used = row_used[read_ptr[ROW_W-1:0]];
  assign issue = stored_rows != '0 &&
      (out_count + OUT_CNT_W'(inflight) + OUT_CNT_W'(issue_used)) <= OUT_CNT_W'(OUT_DEPTH);

  sfx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WRITES * WIDTH)
  ) u_ram (
      .clk  (clk),
      .wen  (ram_wen),
      .waddr(write_ptr[ROW_W-1:0]),
      .wdata(row_wdata),
      .ren  (issue),
      .raddr(read_ptr[ROW_W-1:0]),
      .rdata(row_rdata)
  );

  // ROW SIZES
  // Not reset: a size is read only for a row that has been written.
  always_ff @(posedge clk) begin
    if (ram_wen) begin
      row_used[write_ptr[ROW_W-1:0]] <= write_total;
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      inflight  <= '0;
    end else begin
      if (ram_wen) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (issue) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + (ram_wen ? COUNT_W'(write_total) : '0) -
          (issue ? COUNT_W'(issue_used) : '0);
      inflight <= issue ? issue_used : '0;
    end
  end

  // FORWARD
  // With the output buffer empty as well, the first write is offered at once
  // and is only written to the buffer when it is not taken.
  assign first_data = row_wdata[0];
  assign forward = bypass && out_count == '0 && write_total != '0;
  assign forward_taken = forward && out_ready;

  // OUTPUT BUFFER
  assign out_valid = out_count != '0 || forward;
  assign out_data = out_count != '0 ? out_buffer[out_read] : first_data;
  assign out_pop = out_count != '0 && out_ready;
  assign out_push      = bypass ? OUT_CNT_W'(write_total) - OUT_CNT_W'(forward_taken) :
      OUT_CNT_W'(inflight);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_write <= '0;
      out_read  <= '0;
      out_count <= '0;
    end else begin
      out_write <= out_write + OUT_PTR_W'(out_push);
      out_read  <= out_read + OUT_PTR_W'(out_pop);
      out_count <= out_count + out_push - OUT_CNT_W'(out_pop);
    end
  end

  // A row in flight and a bypass never meet, because the bypass needs the
  // queue empty with nothing in flight.
  always_ff @(posedge clk) begin
    for (int s = 0; s < WRITES; s++) begin
      if (SLOT_W'(s) < inflight) begin
        out_buffer[out_write+OUT_PTR_W'(s)] <= row_rdata[s];
      end
    end
    if (bypass) begin
      for (int i = 0; i < WRITES; i++) begin
        if (write_valid[i] && !(forward_taken && write_offset[i] == '0)) begin
          out_buffer[out_write+OUT_PTR_W'(write_offset[i])-OUT_PTR_W'(forward_taken)] <=
              write_data[i];
        end
      end
    end
  end

  assign occupancy = stored + COUNT_W'(inflight) + COUNT_W'(out_count);

endmodule
