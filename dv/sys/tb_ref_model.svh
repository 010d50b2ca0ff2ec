typedef class tb_home_agent;

// Holder id of a cache: socket * REQUESTERS + agent.
class tb_ref_model;
  line_data_t value[line_addr_t];
  int holder[line_addr_t][int];  // moesi_e of every cache that holds the line
  longint reads_checked;
  longint reads_at[int];  // reads checked, by socket
  longint state_checks;
  longint stale_reads;  // reads of copies cut off by a lost link, not checked
  longint relaxed_reads;  // reads that the lost-link rule allows the memory value for

  // LOST LINKS
  // Interface specification, section Fatal link error and drain. Once the
  // link between sockets a and b is lost, the copies that one holds of lines
  // homed at the other are stale and never checked. A line that the far
  // socket held is relaxed until its next write by an agent of its home
  // socket, and only a read at the home socket may return the value in
  // memory meanwhile. A read from another connected socket is checked as usual.
  bit lost[int][int];
  bit relaxed[line_addr_t];
  bit rewritten[line_addr_t];  // written from a connected socket since the first loss
  tb_home_agent homes[int];  // by socket, for the memory value

  function line_data_t current(line_addr_t line);
    if (!value.exists(line)) value[line] = tb_initial_data(line);
    return value[line];
  endfunction

  function int home_of(line_addr_t line);
    socket_t home;
    if (!tb_decode(line, home)) return -1;
    return int'(home);
  endfunction

  // A copy at the holder's socket of a line homed across a lost link.
  function bit stale(line_addr_t line, int who);
    int home;
    home = home_of(line);
    return who >= 0 && home >= 0 && who / REQUESTERS != home && lost.exists(who / REQUESTERS) &&
        lost[who / REQUESTERS].exists(home);
  endfunction

  function void lose_link(int a, int b);
    if (lost.exists(a) && lost[a].exists(b)) return;
    lost[a][b] = 1;
    lost[b][a] = 1;
    $display("[%0d] reference model: link between sockets %0d and %0d lost", tb_cfg::now, a, b);
    foreach (holder[line]) foreach (holder[line][who]) if (stale(line, who)) relaxed[line] = 1;
  endfunction

  // who is a cache, or -1 - socket for data written to that socket's memory.
  function void read_check(line_addr_t line, line_data_t data, int who, string what);
    int home;
    if (stale(line, who)) begin
      stale_reads++;
      return;
    end
    reads_checked++;
    reads_at[who >= 0 ? who / REQUESTERS : -1 - who]++;
    home = home_of(line);
    if (relaxed.exists(line) && (who >= 0 ? who / REQUESTERS : -1 - who) == home) begin
      if (data === current(line)) return;
      if (homes.exists(home) && data === homes[home].read_memory(line)) begin
        relaxed_reads++;
        return;
      end
      tb_error($sformatf("%s: cache %0d line %h read %h, last written %h or in memory %h after a lost link", what, who,
                         line, data[63:0], current(line) [63:0], homes[home].read_memory(line) [63:0]));
      return;
    end
    if (data !== current(line))
      tb_error($sformatf("%s: cache %0d line %h read %h, last written %h%s", what, who, line, data[63:0],
                         current(line) [63:0], relaxed.exists(line) ? ", a line relaxed by a lost link read away from its home" : ""));
  endfunction

  function void write(line_addr_t line, line_data_t data, int who);
    if (!holder.exists(line) || !holder[line].exists(who) || holder[line][who] != ST_M)
      tb_error($sformatf("cache %0d stores line %h without M", who, line));
    if (stale(line, who)) return;
    value[line] = data;
    if (relaxed.exists(line) && who / REQUESTERS == home_of(line)) relaxed.delete(line);
    if (lost.size() != 0) rewritten[line] = 1;
    tb_trace(line, $sformatf("cache %0d writes %h", who, data[63:0]));
  endfunction

  // Called on every state change of a cache, and for a dirty line held in a
  // writeback buffer until its data leaves the agent.
  function void set_state(line_addr_t line, int who, moesi_e state);
    tb_trace(line, $sformatf("cache %0d now %s", who, tb_state_name(state)));
    if (state == ST_I) begin
      if (holder.exists(line) && holder[line].exists(who)) holder[line].delete(who);
    end else begin
      holder[line][who] = state;

      // a grant that crossed the link before it was lost
      if (stale(line, who) && !rewritten.exists(line)) relaxed[line] = 1;
    end
    check_line(line);
  endfunction

  // Stale copies take no part in the single-writer check.
  function void check_line(line_addr_t line);
    int exclusive, owned, valid;
    string text;
    state_checks++;
    if (!holder.exists(line)) return;
    exclusive = 0;
    owned = 0;
    valid = 0;
    text = "";
    foreach (holder[line][who]) begin
      if (stale(line, who)) continue;
      valid++;
      if (holder[line][who] == ST_M || holder[line][who] == ST_E) exclusive++;
      if (holder[line][who] == ST_O) owned++;
      text = {text, $sformatf(" %0d:%s", who, tb_state_name(moesi_e'(holder[line][who])))};
    end
    if ((exclusive > 0 && valid > 1) || owned > 1)
      tb_error($sformatf("line %h has more than one writer or a writer with readers:%s", line, text));
  endfunction

  function bit dirty_somewhere(line_addr_t line);
    if (!holder.exists(line)) return 1'b0;
    foreach (holder[line][who])
      if (!stale(line, who) && (holder[line][who] == ST_M || holder[line][who] == ST_O)) return 1'b1;
    return 1'b0;
  endfunction

  // Memory must hold the last written value of a line that no cache holds
  // dirty, unless a lost link relaxed the line.
  function bit memory_known(line_addr_t line);
    return !dirty_somewhere(line) && !relaxed.exists(line);
  endfunction

  // Socket-level state of a line: M, O or E of its one writer, else S if any
  // cache holds it, else I.
  function moesi_e socket_state(line_addr_t line, int socket);
    moesi_e state;
    state = ST_I;
    if (!holder.exists(line)) return state;
    foreach (holder[line][who]) begin
      if (who / REQUESTERS != socket) continue;
      if (holder[line][who] != ST_S) return moesi_e'(holder[line][who]);
      state = ST_S;
    end
    return state;
  endfunction

  function void reset_all();
    value.delete();
    holder.delete();
    lost.delete();
    relaxed.delete();
    rewritten.delete();
  endfunction
endclass
