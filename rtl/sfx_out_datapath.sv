// Data buffer of the outbound tracker with its write sources and the two read engines.
module sfx_out_datapath
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int SOCKETS = 2,
    parameter int ENTRIES = OUT_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input out_info_t                 info_q    [ENTRIES],
    input out_ctrl_t                 ctrl_q    [ENTRIES],
    input logic      [  ENTRIES-1:0] dead,
    input logic      [  ENTRIES-1:0] snoop_dead,
    input socket_t                   socket_id,
    input logic      [MAX_LINKS-1:0] usable,

    // READ DATA FROM THE LINK, NEVER STALLED
    input logic       link_write_valid,
    input out_index_t link_write_entry,
    input logic       link_write_beat,
    input beat_t      link_write_data,
    input logic       link_write_last,   // the beat completes its line
    input grant_e     link_write_grant,  // grant of the line, GRANT_ERR if poisoned

    // WRITEBACK DATA FROM THE AGENTS
    input logic wb_push_valid,
    input out_index_t wb_push_entry,
    input logic wb_push_beat,
    input logic wb_push_cancel,
    input beat_t wb_push_data,
    output logic wb_full,
    output logic wb_pop_valid,
    output logic wb_head_valid,  // a beat waits, popped unless link data takes the write port
    output out_index_t wb_pop_entry,
    output logic wb_pop_beat,
    output logic wb_pop_cancel,

    // ENGINE EVENTS
    output logic fab_dat_done_valid,
    output out_index_t fab_dat_done_entry,
    output logic fab_dat_done_drained,  // the line was drained at a fatal link error
    output line_addr_t fab_dat_done_addr,
    output logic link_dat_done_valid,
    output out_index_t link_dat_done_entry,
    output logic link_dat_done_snoop,
    output logic fab_dat_ending,
    output logic link_dat_ending,
    output logic [ENTRIES-1:0] link_hold,

    // TAG RAMS, READ AT THE PICK
    output logic           tag_read,
    output out_index_t     tag_entry,
    input  tag_t           pull_tag,
    input  out_snoop_dst_t snoop_dst,

    sfx_stream_if.src fab_dat_out,
    sfx_stream_if.src link_dat
);

  localparam int BUFFER_ROWS = ENTRIES * BEATS_PER_LINE;
  localparam int ROW_W = $clog2(BUFFER_ROWS);
  localparam int WB_FIFO_DEPTH = 2;
  localparam int OUT_FIFO_DEPTH = 3;
  localparam int WB_COUNT_W = $clog2(WB_FIFO_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);

  typedef struct packed {
    out_index_t entry;
    logic beat;
    logic cancel;
    beat_t data;
  } wb_beat_t;

  // BUFFER PORTS
  logic ram_wen;
  logic [ROW_W-1:0] ram_waddr;
  beat_t ram_wdata;
  logic ram_ren;
  logic [ROW_W-1:0] ram_raddr;
  beat_t ram_rdata;

  // WRITEBACK FIFO
  wb_beat_t wb_push_beat_data;
  wb_beat_t wb_head;
  logic wb_empty;
  logic [WB_COUNT_W-1:0] wb_count;

  // FABRIC DATA ENGINE
  logic fab_busy;
  out_index_t fab_entry;
  logic fab_beat;
  logic fab_no_read;
  logic fab_drained;
  fab_dat_t fab_header;
  fab_dat_t fab_pick_header;
  out_index_t fab_pick_entry;
  logic fab_space;
  logic fab_go;
  logic fab_last;
  logic [ENTRIES-1:0] fab_want;
  logic [OUT_INDEX_W:0] fab_first;
  out_index_t fab_start;  // one past the last pick
  logic fab_pick;
  logic fab_direct;
  logic fab_read_valid;
  logic fab_read_zero;
  fab_dat_t fab_read_header;
  fab_dat_t fab_out_data;
  fab_dat_t fab_out_head;
  logic fab_out_empty;
  logic [OUT_COUNT_W-1:0] fab_out_count;

  // LINK DATA ENGINE
  logic link_busy;
  out_index_t link_entry;
  logic link_beat;
  logic link_snoop;
  link_dat_t link_header;
  link_dat_t link_header_now;
  link_dat_t link_pick_header;
  out_index_t link_pick_entry;
  logic link_pick_snoop;
  logic link_space;
  logic link_go;
  logic link_last;
  logic [ENTRIES-1:0] link_want;
  logic [OUT_INDEX_W:0] link_first;
  out_index_t link_start;  // one past the last pick
  logic link_pick;
  logic link_read_valid;
  link_dat_t link_read_header;
  link_dat_t link_out_data;
  link_dat_t link_out_head;
  logic link_out_empty;
  logic [OUT_COUNT_W-1:0] link_out_count;
  logic link_head_ok;
  logic link_head_ready;

  // READ PORT ARBITRATION
  logic fab_read_want;
  logic link_read_want;
  logic fab_read_grant;
  logic link_read_grant;
  logic favour_link;

  // ---------------------------------------------------------------------------
  // BUFFER
  // ---------------------------------------------------------------------------
  sfx_ram_1r1w #(
      .DEPTH(BUFFER_ROWS),
      .WIDTH(BEAT_W)
  ) u_buffer (
      .clk  (clk),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // WRITE PORT
  // ---------------------------------------------------------------------------
  // Link data always wins the write port; writeback beats wait in the FIFO
  // for a cycle without link data. A cancel needs no write and leaves at once.
  assign wb_push_beat_data = '{
          entry: wb_push_entry,
          beat: wb_push_beat,
          cancel: wb_push_cancel,
          data: wb_push_data
      };

  sfx_fabric_fifo #(
      .T    (wb_beat_t),
      .DEPTH(WB_FIFO_DEPTH)
  ) u_wb_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wb_push_valid),
      .push_data(wb_push_beat_data),
      .pop      (wb_pop_valid),
      .head     (wb_head),
      .empty    (wb_empty),
      .count    (wb_count)
  );

  assign wb_full       = wb_count == WB_COUNT_W'(WB_FIFO_DEPTH);
  assign wb_pop_valid  = !wb_empty && (wb_head.cancel || !link_write_valid);
  assign wb_head_valid = !wb_empty;
  assign wb_pop_entry  = wb_head.entry;
  assign wb_pop_beat   = wb_head.beat;
  assign wb_pop_cancel = wb_head.cancel;

  always_comb begin
    ram_wen   = 1'b0;
    ram_waddr = ROW_W'({link_write_entry, link_write_beat});
    ram_wdata = link_write_data;
    if (link_write_valid) begin
      ram_wen = 1'b1;
    end else if (wb_pop_valid && !wb_head.cancel) begin
      ram_wen   = 1'b1;
      ram_waddr = ROW_W'({wb_head.entry, wb_head.beat});
      ram_wdata = wb_head.data;
    end
  end

  // ---------------------------------------------------------------------------
  // READ PORT
  // ---------------------------------------------------------------------------
  assign fab_read_want   = fab_busy && fab_space && !fab_no_read;
  assign link_read_want  = link_busy && link_space;
  assign link_read_grant = link_read_want && (favour_link || !fab_read_want);
  assign fab_read_grant  = fab_read_want && !link_read_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) favour_link <= 1'b0;
    else if (fab_read_want && link_read_want) favour_link <= !favour_link;
  end

  assign ram_ren = fab_read_grant || link_read_grant;
  assign ram_raddr = link_read_grant ? ROW_W'({link_entry, link_beat}) : ROW_W'({fab_entry, fab_beat});

  // ---------------------------------------------------------------------------
  // FABRIC DATA ENGINE
  // ---------------------------------------------------------------------------
  // Delivers both beats of a read to the requester. An error completion
  // carries zero data and does not use the read port.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fab_want[e] = ctrl_q[e].state == OS_RD_DELIVER && !(fab_busy && fab_entry == OUT_INDEX_W'(e));
    end
  end

  // Lines are picked round robin from the entry after the last pick, because
  // allocation refills the lowest entries first. A line whose last beat is
  // written in this cycle is picked at once when no other line waits, which
  // saves the cycle its entry would spend in the deliver state before the pick.
  assign fab_first = find_next(OUT_ENTRIES'(fab_want), fab_start);
  assign fab_space = (fab_out_count + OUT_COUNT_W'(fab_read_valid)) < OUT_COUNT_W'(OUT_FIFO_DEPTH);
  assign fab_go = fab_busy && fab_space && (fab_no_read || fab_read_grant);
  assign fab_last = fab_go && fab_beat;
  assign fab_direct = !fab_first[OUT_INDEX_W] && link_write_valid && link_write_last;
  assign fab_pick = (!fab_busy || fab_last) && (fab_first[OUT_INDEX_W] || fab_direct);

  assign fab_dat_done_valid = fab_last;
  assign fab_dat_done_entry = fab_entry;
  assign fab_dat_done_drained = fab_drained;
  assign fab_dat_done_addr = fab_header.addr;
  assign fab_dat_ending = fab_busy && fab_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fab_busy    <= 1'b0;
      fab_beat    <= 1'b0;
      fab_drained <= 1'b0;
    end else begin
      if (fab_pick) begin
        fab_busy    <= 1'b1;
        fab_beat    <= 1'b0;
        fab_drained <= !fab_direct && ctrl_q[fab_pick_entry].drained;
      end else if (fab_last) begin
        fab_busy <= 1'b0;
      end else if (fab_go) begin
        fab_beat <= 1'b1;
      end
    end
  end

  assign fab_pick_entry = fab_direct ? link_write_entry : fab_first[OUT_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) fab_start <= '0;
    else if (fab_pick) fab_start <= fab_pick_entry + 1'b1;
  end

  always_comb begin
    fab_pick_header = '0;
    fab_pick_header.op = FDAT_DATA;
    fab_pick_header.dst = info_q[fab_pick_entry].src;
    fab_pick_header.src = NODE_BRIDGE;
    fab_pick_header.tag = info_q[fab_pick_entry].txn;
    fab_pick_header.home_tag = {TAG_OUT, fab_pick_entry};
    fab_pick_header.state = ctrl_q[fab_pick_entry].err ? GRANT_ERR : ctrl_q[fab_pick_entry].grant;
    fab_pick_header.poison = ctrl_q[fab_pick_entry].err;
    fab_pick_header.addr = info_q[fab_pick_entry].addr;
    if (fab_direct) begin
      fab_pick_header.state  = link_write_grant;
      fab_pick_header.poison = link_write_grant == GRANT_ERR;
    end
  end

  always_ff @(posedge clk) begin
    if (fab_pick) begin
      fab_entry   <= fab_pick_entry;
      fab_no_read <= fab_pick_header.poison;
      fab_header  <= fab_pick_header;
    end
  end

  // read result, one cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fab_read_valid <= 1'b0;
    end else begin
      fab_read_valid <= fab_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fab_go) begin
      fab_read_header      <= fab_header;
      fab_read_header.beat <= fab_beat;
      fab_read_zero        <= fab_no_read;
    end
  end

  always_comb begin
    fab_out_data      = fab_read_header;
    fab_out_data.data = fab_read_zero ? '0 : ram_rdata;
  end

  sfx_fabric_fifo #(
      .T    (fab_dat_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_fab_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fab_read_valid),
      .push_data(fab_out_data),
      .pop      (fab_dat_out.valid && fab_dat_out.ready),
      .head     (fab_out_head),
      .empty    (fab_out_empty),
      .count    (fab_out_count)
  );

  assign fab_dat_out.valid = !fab_out_empty;
  assign fab_dat_out.data  = fab_out_head;

  // ---------------------------------------------------------------------------
  // LINK DATA ENGINE
  // ---------------------------------------------------------------------------
  // Sends pulled writeback data to the home and data taken by a crossing
  // snoop to the snooping socket.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      link_want[e] = ((ctrl_q[e].state == OS_WB_SEND && !dead[e]) ||
                      (ctrl_q[e].snoop_pending && !snoop_dead[e])) &&
          !(link_busy && link_entry == OUT_INDEX_W'(e));
      link_hold[e] = link_busy && link_entry == OUT_INDEX_W'(e);
    end
  end

  assign link_first = find_next(OUT_ENTRIES'(link_want), link_start);
  assign link_space = (link_out_count + OUT_COUNT_W'(link_read_valid)) <
      OUT_COUNT_W'(OUT_FIFO_DEPTH);
  assign link_go = link_read_grant;
  assign link_last = link_go && link_beat;
  assign link_pick = (!link_busy || link_last) && link_first[OUT_INDEX_W];

  assign link_dat_done_valid = link_last;
  assign link_dat_done_entry = link_entry;
  assign link_dat_done_snoop = link_snoop;
  assign link_dat_ending = link_busy && link_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_busy <= 1'b0;
      link_beat <= 1'b0;
    end else begin
      if (link_pick) begin
        link_busy <= 1'b1;
        link_beat <= 1'b0;
      end else if (link_last) begin
        link_busy <= 1'b0;
      end else if (link_go) begin
        link_beat <= 1'b1;
      end
    end
  end

  assign link_pick_entry = link_first[OUT_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) link_start <= '0;
    else if (link_pick) link_start <= link_pick_entry + 1'b1;
  end

  assign link_pick_snoop = ctrl_q[link_pick_entry].snoop_pending;

  always_comb begin
    link_pick_header = '0;
    if (link_pick_snoop) begin
      link_pick_header.socket = ctrl_q[link_pick_entry].snoop_socket;
    end else begin
      link_pick_header.socket = info_q[link_pick_entry].home;
      link_pick_header.meta   = DMETA_WB_DATA;
    end
  end

  // The tag and the snoop's meta are read from the tag RAMs at the pick. The
  // RAM outputs hold until the next pick, which reads them no earlier than
  // the cycle of the last beat's read.
  assign tag_read  = link_pick;
  assign tag_entry = link_pick_entry;

  always_comb begin
    link_header_now = link_header;
    if (link_snoop) begin
      link_header_now.tag  = snoop_dst.tag;
      link_header_now.meta = snoop_dst.meta;
    end else begin
      link_header_now.tag = pull_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (link_pick) begin
      link_entry  <= link_pick_entry;
      link_snoop  <= link_pick_snoop;
      link_header <= link_pick_header;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_read_valid <= 1'b0;
    end else begin
      link_read_valid <= link_go;
    end
  end

  always_ff @(posedge clk) begin
    if (link_go) begin
      link_read_header      <= link_header_now;
      link_read_header.beat <= link_beat;
    end
  end

  always_comb begin
    link_out_data      = link_read_header;
    link_out_data.data = ram_rdata;
  end

  sfx_fabric_fifo #(
      .T    (link_dat_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_link_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (link_read_valid),
      .push_data(link_out_data),
      .pop      (!link_out_empty && (link_head_ready || !link_head_ok)),
      .head     (link_out_head),
      .empty    (link_out_empty),
      .count    (link_out_count)
  );

  // Beat 0 is offered only once beat 1 is queued behind it, so the link can
  // send the two flits of a line back to back. Data for a dead link is
  // dropped at the head.
  assign link_head_ok = link_ok(usable, socket_id, link_out_head.socket, SOCKETS);
  assign link_head_ready = link_dat.ready && link_dat.valid;
  assign link_dat.valid  = !link_out_empty && link_head_ok &&
      (link_out_head.beat || link_out_count >= OUT_COUNT_W'(2));
  assign link_dat.data = link_out_head;

endmodule
