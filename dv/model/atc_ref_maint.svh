// Maintenance commands in the exact model and the scoreboard

localparam int MAINT_CLEAN = 1;
localparam int MAINT_INVALIDATE = 2;
localparam int MAINT_CLEAN_INVALIDATE = 3;

// Call the command functions once the command is done, when memory holds
// every write-back that it caused. An invalidated line then reads as memory.
class atc_ref_maint_model extends atc_ref_model;
  function new(int set_w);
    super.new(set_w);
  endfunction

  // Applies op to one valid way; returns 1 when a dirty line was cleaned
  protected function bit maint_way(int set, int way, int op);
    logic [41:0] key = lines[set][way];
    bit cleaned = 1'b0;
    if (!valid[set][way]) return 1'b0;
    if (op == MAINT_CLEAN || op == MAINT_CLEAN_INVALIDATE) begin
      cleaned = dirty[set][way];
      dirty[set][way] = 1'b0;
    end
    if (op == MAINT_INVALIDATE) image.set_line(key, memory.get_line(key));
    if (op == MAINT_INVALIDATE || op == MAINT_CLEAN_INVALIDATE) begin
      valid[set][way] = 1'b0;
      dirty[set][way] = 1'b0;
    end
    return cleaned;
  endfunction

  function bit maint_set_way(int set, int way, int op);
    return maint_way(set, way, op);
  endfunction

  // Lines first .. first + count - 1; returns the number of dirty lines cleaned
  function int maint_range(logic [38:0] first, int count, int op);
    int cleaned = 0;
    for (int index = 0; index < count; index++) begin
      logic [38:0] laddr = first + 39'(index);
      int set = set_of(laddr);
      int way = find_way(set, laddr);
      if (way >= 0) cleaned += int'(maint_way(set, way, op));
    end
    return cleaned;
  endfunction

  // Way contents
  function bit way_valid(int set, int way);
    return valid[set][way];
  endfunction

  function bit way_dirty(int set, int way);
    return valid[set][way] && dirty[set][way];
  endfunction

  function logic [38:0] way_laddr(int set, int way);
    return lines[set][way][41:3];
  endfunction

  // Line as memory holds it now
  function logic [511:0] memory_line(logic [47:0] addr);
    return memory.get_line(addr[47:6]);
  endfunction
endclass

// Tests call maint_row for every trace row of an invalidating range
// command, so later allocations of those lines are not taken for a second
// copy. A row of a line whose fill is pending leaves it alone, because the
// command acts on that line again after the install. Rows that report an
// eviction are already handled by the scoreboard itself.
class atc_maint_scoreboard extends atc_scoreboard;
  function new(int set_w);
    super.new(set_w);
  endfunction

  function void maint_row(logic [38:0] laddr, int op);
    int set = set_of(laddr);
    if (op != MAINT_INVALIDATE && op != MAINT_CLEAN_INVALIDATE) return;
    if (!line_way.exists(laddr) || !valid[set][line_way[laddr]]) return;
    valid[set][line_way[laddr]] = 1'b0;
    line_way.delete(laddr);
  endfunction

  // Set/way commands, applied once the command is done
  function void maint_set_way(int set, int way, int op);
    if (op != MAINT_INVALIDATE && op != MAINT_CLEAN_INVALIDATE) return;
    if (!valid[set][way]) return;
    line_way.delete(held[set][way]);
    valid[set][way] = 1'b0;
  endfunction

  // An invalidate dropped the line's data, so reads see memory again. Only
  // for a line with no write in flight.
  function void maint_discard(logic [47:0] addr);
    logic [41:0] key = addr[47:6];
    line_writes.delete(key);
    base.set_line(key, memory.get_line(key));
  endfunction

  function bit line_valid(logic [38:0] laddr);
    return line_way.exists(laddr) && valid[set_of(laddr)][line_way[laddr]];
  endfunction
endclass
