module tb_link_mon
  import sfx_pkg::*;
  import tb_sys_pkg::*;
#(
    parameter string NAME = "link",
    parameter int BEATS = 1  // PHY beats per flit
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    link_up,  // phy_link_up of the sending end
    input logic                    valid,
    input logic [FLIT_W/BEATS-1:0] flit
);
  localparam int LANE_W = FLIT_W / BEATS;

  longint slots;  // flit slots, BEATS cycles each
  longint data_first;  // data flits sent for the first time
  longint replayed;
  longint flits[4];
  longint sent_vc[VCS];  // messages sent for the first time, by VC
  longint returned_vc[VCS];  // credits returned in first-time flits, by VC
  longint back_invalidations;
  longint replay_requests;
  longint gaps;  // runs of sequence numbers never sent
  longint rsp_ops[16];  // first-time RSP headers by opcode
  longint link_ctl[8];  // link flits by link_ctl_e
  int next_seq;
  bit in_gap;
  bit want_beat1;  // the second flit of a line must follow the first
  tag_t beat1_tag;
  bit idle_split;  // reported once
  int beat;  // PHY beat expected next
  int slot_cycle;
  logic [FLIT_W-1:0] assembled;
  int req_lines[line_addr_t];  // first-time REQ headers by line
  int bi_lines[line_addr_t];  // first-time back-invalidations by line
  longint lone_beats;

  function automatic void clear();
    slots = 0;
    data_first = 0;
    replayed = 0;
    back_invalidations = 0;
    replay_requests = 0;
    gaps = 0;
    for (int k = 0; k < 16; k++) rsp_ops[k] = 0;
    for (int k = 0; k < 8; k++) link_ctl[k] = 0;
    next_seq = 0;
    in_gap = 0;
    want_beat1 = 0;
    idle_split = 0;
    beat = 0;
    slot_cycle = 0;
    lone_beats = 0;
    req_lines.delete();
    bi_lines.delete();
    for (int k = 0; k < 4; k++) flits[k] = 0;
    for (int k = 0; k < VCS; k++) begin
      sent_vc[k] = 0;
      returned_vc[k] = 0;
    end
  endfunction

  initial clear();

  // One whole flit, first sent or replayed.
  function automatic void take(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    flit_hdr_t header;
    logic [FLIT_PAYLOAD_W-1:0] payload;
    bit first;
    int behind;
    data_tag_t data_tag;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    payload = flit[FLIT_PAYLOAD_W-1:0];
    flits[trailer.kind]++;
    if (trailer.crc !== tb_crc16({flit[FLIT_PAYLOAD_W+31:FLIT_PAYLOAD_W], payload}))
      tb_error($sformatf("%s: transmitted flit with a bad CRC (kind %0d seq %0d)", NAME, trailer.kind, trailer.seq));
    if (trailer.kind == FLIT_IDLE || trailer.kind == FLIT_LINK) begin
      if (trailer.kind == FLIT_IDLE && want_beat1 && !idle_split) begin
        tb_error($sformatf("%s: an idle flit split the data flits to tag %h", NAME, beat1_tag));
        idle_split = 1;
      end
      if (trailer.credit_count != 0 || trailer.credit_vc != 0 || trailer.seq != 0)
        tb_error($sformatf("%s: credits or seq in an unsequenced flit (kind %0d)", NAME, trailer.kind));
      if (trailer.kind == FLIT_LINK) link_ctl[trailer.kind_field[2:0]]++;
      if (trailer.kind == FLIT_LINK && trailer.kind_field[2:0] == LCTL_REPLAY_REQ) begin
        if (replay_requests < 4)
          $display("[%0d] %s: replay request from seq %0d, ack %0d", tb_cfg::now, NAME, payload[SEQ_W-1:0],
                   trailer.ack);
        replay_requests++;
      end
    end else begin
      first = int'(trailer.seq) == next_seq;
      behind = (next_seq - int'(trailer.seq) + 128) % 128;
      if (first) begin
        in_gap = 0;
        if (want_beat1 && trailer.kind != FLIT_DATA)
          tb_error($sformatf("%s: a control flit split the data flits to tag %h", NAME, beat1_tag));
        next_seq = (next_seq + 1) % 128;
        returned_vc[trailer.credit_vc] += trailer.credit_count;
        if (trailer.kind == FLIT_DATA) begin
          data_first++;
          sent_vc[VC_DAT]++;
          data_tag = trailer.kind_field;
          if (want_beat1 && (!data_tag.beat || data_tag.tag != beat1_tag))
            tb_error($sformatf("%s: second flit of the line to tag %h did not follow the first", NAME, beat1_tag));
          if (!want_beat1 && data_tag.beat)
            tb_error($sformatf("%s: data flit beat 1 to tag %h sent first", NAME, data_tag.tag));
          want_beat1 = !data_tag.beat;
          beat1_tag = data_tag.tag;
        end else begin
          if (payload[255:252] != 0) tb_error($sformatf("%s: control flit bits 255:252 set", NAME));
          for (int h = 0; h < HDRS_PER_FLIT; h++) begin
            header = payload[h*HDR_W+:HDR_W];
            if (header.valid) sent_vc[header.vc]++;
            if (header.valid && header.vc == VC_REQ) req_lines[header.addr]++;
            if (header.valid && header.vc == VC_RSP) begin
              rsp_ops[header.op]++;
              if (header.op == LRSP_ERR_COMP && rsp_ops[header.op] <= 4)
                $display("[%0d] %s: LRSP_ERR_COMP for line %h to tag %h", tb_cfg::now, NAME, header.addr,
                         header.dst_tag);
            end
            if (header.valid && header.vc == VC_SNP && header.op == LSNP_INV && header.src_tag.space == TAG_EVICT) begin
              back_invalidations++;
              bi_lines[header.addr]++;
            end
          end
        end
      end else if (behind >= 1 && behind <= REPLAY_DEPTH) begin
        replayed++;
      end else if (!in_gap) begin
        // A flit ahead of the next new number is reported once per gap.
        // The monitor keeps waiting for the missing number, as the peer's
        // receiver does, so its counts stay those of in-order acceptance.
        tb_error($sformatf("%s: sequence %0d sent while the next new one is %0d", NAME, trailer.seq, next_seq));
        gaps++;
        in_gap = 1;
      end
    end
  endfunction

  // The first valid beat after reset is beat 0, and a flit's beats come on
  // consecutive cycles. A fall of phy_link_up may cut a flit after its first
  // beat, and the PHY drops that lone beat.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
    end else begin
      slot_cycle = (slot_cycle + 1) % BEATS;
      if (slot_cycle == 0) slots++;
      if (valid) begin
        assembled[beat*LANE_W+:LANE_W] = flit;
        beat = (beat + 1) % BEATS;
        if (beat == 0) take(assembled);
      end else if (beat != 0 && link_up !== 1'b1) begin
        beat = 0;
      end else if (beat != 0) begin
        if (lone_beats == 0) tb_error($sformatf("%s: beat %0d of a flit missing", NAME, beat));
        lone_beats++;
        beat = 0;
      end
    end
  end
endmodule
