// ============================================================================
// ebr_fetch_source.svh : instruction source interface
// ============================================================================

class ebr_instruction;
  longint unsigned       pc;
  bit                    compressed;
  bit                    branch;
  ebr_pkg::branch_kind_e kind;
  longint unsigned       decoded_target;
  bit                    taken;
  longint unsigned       next_pc;
  bit                    destination_valid;
  int unsigned           destination;
  bit                    exception;
  bit                    done;
  int unsigned           latency;
  int                    snapshot;

  // wrong-path event raised when the instruction executes
  bit                    event_valid;
  ebr_pkg::event_class_e event_class;
  longint unsigned       address;
  int unsigned           tlb_misses;

  // directed stimulus
  int                    label = -1;
  bit                    held;
  bit                    end_group;
  bit                    wrong_path;
endclass

virtual class ebr_fetch_source;
  pure virtual function ebr_instruction next();
  pure virtual function void redirect(int snapshot, longint unsigned pc);
  pure virtual function void retire(int snapshot);

  // The next redirect resumes at a trap vector
  virtual function void trap_next();
  endfunction
endclass
