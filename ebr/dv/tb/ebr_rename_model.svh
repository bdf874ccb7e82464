// ============================================================================
// ebr_rename_model.svh : rename map, free list and tag credit
// ============================================================================

class ebr_rename_model;
  localparam int unsigned FREELIST_ENTRIES = ebr_pkg::FREELIST_ENTRIES;

  ebr_pkg::rename_map_t    map;
  ebr_pkg::rename_map_t    committed_map;
  ebr_pkg::preg_t          freelist[FREELIST_ENTRIES];
  int unsigned             head;
  int unsigned             committed_head;
  int unsigned             in_flight;
  ebr_pkg::tag_t           next_tag;
  int unsigned             live_tags;

  function new();
    reset();
  endfunction

  function void reset();
    for (int r = 0; r < ebr_config_pkg::LOG_REGS; r++) begin
      map[r]           = ebr_pkg::PREG_W'(r);
      committed_map[r] = ebr_pkg::PREG_W'(r);
    end
    for (int i = 0; i < FREELIST_ENTRIES; i++) begin
      freelist[i] = ebr_pkg::PREG_W'(ebr_config_pkg::LOG_REGS + i);
    end
    head           = 0;
    committed_head = 0;
    in_flight      = 0;
    next_tag       = '0;
    live_tags      = 0;
  endfunction

  function int unsigned free_registers();
    return FREELIST_ENTRIES - in_flight;
  endfunction

  function int unsigned free_tags();
    return ebr_config_pkg::TAGS - live_tags;
  endfunction

  // Take a register for one destination
  function void allocate(ebr_rob_entry entry);
    int unsigned logical = entry.inst.destination;
    entry.previous_physical = map[logical];
    entry.physical          = freelist[head];
    map[logical]            = entry.physical;
    head                    = (head + 1) % FREELIST_ENTRIES;
    in_flight++;
  endfunction

  // The committed slot of the circular list is the one this instruction took,
  // so the register it replaced goes back into that same slot.
  function void commit(ebr_rob_entry entry);
    if (entry.has_destination()) begin
      freelist[committed_head]              = entry.previous_physical;
      committed_map[entry.inst.destination] = entry.physical;
      committed_head                        = (committed_head + 1) % FREELIST_ENTRIES;
      in_flight--;
    end
    if (entry.inst.branch) live_tags--;
  endfunction

  function void squash(ebr_rob_entry entry);
    if (entry.has_destination()) in_flight--;
    if (entry.inst.branch) live_tags--;
  endfunction
endclass
