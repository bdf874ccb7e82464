// ============================================================================
// ebr_rob_model.svh : reorder buffer model
// ============================================================================

class ebr_rob_model;
  ebr_rob_entry  slot[ebr_config_pkg::ROB_ENTRIES];
  ebr_pkg::rob_t head;
  ebr_pkg::rob_t tail;
  int unsigned   count;
  int unsigned   wraps;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (slot[i]) slot[i] = null;
    head  = '0;
    tail  = '0;
    count = 0;
  endfunction

  function bit full();
    return count >= ebr_config_pkg::ROB_ENTRIES;
  endfunction

  function void push(ebr_rob_entry entry);
    entry.rob             = tail;
    slot[tail.index]      = entry;
    tail                  = ebr_pkg::rob_add(tail, 1);
    if (tail.index == 0) wraps++;
    count++;
  endfunction

  function ebr_rob_entry oldest();
    if (count == 0) return null;
    return slot[head.index];
  endfunction

  function void pop();
    slot[head.index] = null;
    head             = ebr_pkg::rob_add(head, 1);
    count--;
  endfunction

  function ebr_rob_entry find(ebr_pkg::rob_t rob);
    ebr_rob_entry entry;
    if (int'(rob.index) >= ebr_config_pkg::ROB_ENTRIES) return null;
    entry = slot[rob.index];
    if (entry == null || entry.rob != rob) return null;
    return entry;
  endfunction

  // Remove entries from the tail down to, not including, the given index
  function void squash_younger(ebr_pkg::rob_t rob, ref ebr_rob_entry removed[$]);
    ebr_pkg::rob_t keep_tail = ebr_pkg::rob_add(rob, 1);
    while (count > 0 && tail != keep_tail) begin
      if (tail.index == 0) begin
        tail.index = ebr_pkg::ROB_INDEX_W'(ebr_config_pkg::ROB_ENTRIES - 1);
        tail.wrap  = ~tail.wrap;
      end else begin
        tail.index = tail.index - 1'b1;
      end
      removed.push_back(slot[tail.index]);
      slot[tail.index] = null;
      count--;
    end
  endfunction

  function void flush(ebr_pkg::rob_t new_head, ref ebr_rob_entry removed[$]);
    while (count > 0) begin
      removed.push_back(slot[head.index]);
      pop();
    end
    head = new_head;
    tail = new_head;
  endfunction
endclass
