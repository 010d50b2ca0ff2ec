// Holder id of a cache: socket * REQUESTERS + agent.
class tb_ref_model;
  line_data_t value[line_addr_t];
  int holder[line_addr_t][int];  // moesi_e of every cache that holds the line
  longint reads_checked;
  longint state_checks;

  function line_data_t current(line_addr_t line);
    if (!value.exists(line)) value[line] = tb_initial_data(line);
    return value[line];
  endfunction

  function void read_check(line_addr_t line, line_data_t data, int who, string what);
    reads_checked++;
    if (data !== current(line))
      tb_error($sformatf("%s: cache %0d line %h read %h, last written %h", what, who, line,
                         data[63:0], current(line) [63:0]));
  endfunction

  function void write(line_addr_t line, line_data_t data, int who);
    if (!holder.exists(line) || !holder[line].exists(who) || holder[line][who] != ST_M)
      tb_error($sformatf("cache %0d stores line %h without M", who, line));
    value[line] = data;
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
    end
    check_line(line);
  endfunction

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
    foreach (holder[line][who]) if (holder[line][who] == ST_M || holder[line][who] == ST_O) return 1'b1;
    return 1'b0;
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
  endfunction
endclass
