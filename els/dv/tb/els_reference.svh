// ============================================================================
// els_reference.svh : transaction-level reference model of one hart
// ============================================================================

// ----------------------------------------------------------------------------
// Value rules
// ----------------------------------------------------------------------------
// Bytes of an access taken from the aligned doubleword that holds it
function automatic longint unsigned els_raw(longint unsigned word, longint unsigned address,
                                            int unsigned size);
  longint unsigned shifted = word >> (8 * (address & 7));
  if (size >= 8) return shifted;
  return shifted & ((64'd1 << (8 * size)) - 1);
endfunction

function automatic longint unsigned els_extend(longint unsigned raw, int unsigned size,
                                               bit is_signed, bit fp_word);
  longint unsigned mask;
  if (size >= 8) return raw;
  mask = (64'd1 << (8 * size)) - 1;
  raw &= mask;
  if (fp_word) return raw | 64'hFFFF_FFFF_0000_0000;
  if (is_signed && raw[8*size-1]) return raw | ~mask;
  return raw;
endfunction

function automatic longint unsigned els_amo_result(amo_function_e amo, longint unsigned old,
                                                   longint unsigned operand, int unsigned size);
  longint signed   old_signed;
  longint signed   operand_signed;
  longint unsigned old_unsigned;
  longint unsigned operand_unsigned;
  longint unsigned result;

  if (size == 4) begin
    old_signed       = longint'(int'(old[31:0]));
    operand_signed   = longint'(int'(operand[31:0]));
    old_unsigned     = 64'(old[31:0]);
    operand_unsigned = 64'(operand[31:0]);
  end else begin
    old_signed       = old;
    operand_signed   = operand;
    old_unsigned     = old;
    operand_unsigned = operand;
  end
  case (amo)
    AMO_ADD:  result = old + operand;
    AMO_SWAP: result = operand;
    AMO_XOR:  result = old ^ operand;
    AMO_AND:  result = old & operand;
    AMO_OR:   result = old | operand;
    AMO_MIN:  result = (operand_signed < old_signed) ? operand : old;
    AMO_MAX:  result = (operand_signed > old_signed) ? operand : old;
    AMO_MINU: result = (operand_unsigned < old_unsigned) ? operand : old;
    AMO_MAXU: result = (operand_unsigned > old_unsigned) ? operand : old;
    default:  result = old;
  endcase
  if (size == 4) result &= 64'hFFFF_FFFF;
  return result;
endfunction

function automatic bit [7:0] els_mask(longint unsigned address, int unsigned size);
  return 8'(((16'd1 << size) - 1) << (address & 7));
endfunction

// ----------------------------------------------------------------------------
// In-order model of one hart
// ----------------------------------------------------------------------------
// Committed values are checked per byte against the coherence order. A byte
// with an older own store that has not drained must return that store's
// data. Otherwise it may return any write no older than the own store's and
// no older than what an older load of that byte returned.
class els_own_write;
  byte unsigned    value;
  bit              visible;
  longint unsigned order;
endclass

class els_hart_reference;
  int unsigned        hart;
  els_coherent_memory memory;
  longint unsigned    observed[longint unsigned];
  els_own_write       own[longint unsigned];
  els_op              drain_queue[$];
  int unsigned        loads_checked;
  int unsigned        stores_drained;
  int unsigned        atomics_checked;
  int unsigned        exceptions_checked;
  int unsigned        value_errors;
  int unsigned        shared_values_newer;

  function new(int unsigned hart, els_coherent_memory memory);
    this.hart   = hart;
    this.memory = memory;
  endfunction

  // A reset of the hart loses its uncommitted work only, so the model keeps
  // nothing but what memory already holds.
  function void reset();
    drain_queue.delete();
    foreach (own[address]) begin
      if (!own[address].visible) own.delete(address);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Exceptions
  // --------------------------------------------------------------------------
  function bit expect_misaligned(els_op op);
    return op.kind != OP_FENCE && op.misaligned();
  endfunction

  function bit expect_fault(els_op op);
    return op.kind != OP_FENCE && !op.misaligned() && els_is_fault(op.address);
  endfunction

  function bit expect_exception(els_op op);
    return expect_misaligned(op) || expect_fault(op);
  endfunction

  // --------------------------------------------------------------------------
  // Byte checks
  // --------------------------------------------------------------------------
  function bit byte_allowed(longint unsigned address, byte unsigned value, bit commit);
    longint unsigned lower = 0;
    memory.touch(address);
    if (own.exists(address)) begin
      if (!own[address].visible) return value == own[address].value;
      lower = own[address].order;
    end
    if (observed.exists(address) && observed[address] > lower) lower = observed[address];
    for (int i = 0; i < memory.history[address].size(); i++) begin
      els_write_record record = memory.history[address][i];
      if (record.order >= lower && record.value == value) begin
        if (commit) observed[address] = record.order;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function byte unsigned byte_expected(longint unsigned address);
    if (own.exists(address) && !own[address].visible) return own[address].value;
    return memory.read_byte(address);
  endfunction

  // Checks the extension form, then every byte, and records what it read
  function bit check_value(els_op op, longint unsigned value, string what);
    longint unsigned raw = els_raw(value << (8 * (op.address & 7)), op.address, op.size);
    longint unsigned expected_raw = 0;
    bit              good = 1'b1;

    if (els_extend(raw, op.size, op.is_signed, op.fp_word) != value) begin
      els_fail($sformatf("hart %0d %s: %s value %016h is not extended (signed %0d fp %0d)",
                         hart, op.describe(), what, value, op.is_signed, op.fp_word));
      value_errors++;
      return 1'b0;
    end
    for (int i = 0; i < int'(op.size); i++) begin
      longint unsigned address = op.address + i;
      expected_raw |= longint'(byte_expected(address)) << (8 * i);
      if (!byte_allowed(address, byte'(raw >> (8 * i)), 1'b0)) good = 1'b0;
    end
    if (!good) begin
      els_fail($sformatf("hart %0d %s: %s value %016h, expected %016h", hart, op.describe(),
                         what, value, els_extend(expected_raw, op.size, op.is_signed,
                                                 op.fp_word)));
      value_errors++;
      return 1'b0;
    end
    for (int i = 0; i < int'(op.size); i++) begin
      void'(byte_allowed(op.address + i, byte'(raw >> (8 * i)), 1'b1));
    end
    if (raw != expected_raw && op.kind != OP_AMO) begin
      shared_values_newer++;
      if ($test$plusargs("trace_values")) begin
        $display("%0d hart %0d %s read %016h, memory now %016h", els_cycle, hart, op.describe(),
                 raw, expected_raw);
      end
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Commit of each kind
  // --------------------------------------------------------------------------
  function void commit(els_op op);
    case (op.kind)
      OP_LOAD, OP_LR: begin
        loads_checked++;
        void'(check_value(op, op.value, "load"));
      end
      OP_STORE: begin
        for (int i = 0; i < int'(op.size); i++) begin
          els_own_write write = new();
          write.value   = byte'(op.data >> (8 * i));
          write.visible = 1'b0;
          own[op.address + i] = write;
        end
        drain_queue.push_back(op);
      end
      OP_AMO: begin
        atomics_checked++;
        void'(check_value(op, op.value, "AMO old"));
        own_visible(op, op.write_sequence);
      end
      OP_SC: begin
        atomics_checked++;
        if (op.value == 0) own_visible(op, op.write_sequence);
      end
      default: ;
    endcase
  endfunction

  function void own_visible(els_op op, longint unsigned order);
    for (int i = 0; i < int'(op.size); i++) begin
      els_own_write write = new();
      write.value    = byte'(memory.read_byte(op.address + i));
      write.visible  = 1'b1;
      write.order = order;
      own[op.address + i] = write;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drain port
  // --------------------------------------------------------------------------
  function void drained(longint unsigned address, longint unsigned data, bit [7:0] mask, bit io,
                        longint unsigned order);
    els_op    op;
    bit [7:0] expected_mask;
    stores_drained++;
    if (drain_queue.size() == 0) begin
      els_fail($sformatf("hart %0d: drain of %0h with no committed store", hart, address));
      return;
    end
    op            = drain_queue.pop_front();
    expected_mask = els_mask(op.address, op.size);
    if ((address >> 3) != (op.address >> 3) || mask != expected_mask || io != els_is_io(op.address)) begin
      els_fail($sformatf("hart %0d: drain address %0h mask %02h io %0d, expected %s mask %02h io %0d",
                         hart, address, mask, io, op.describe(), expected_mask,
                         els_is_io(op.address)));
    end
    for (int i = 0; i < 8; i++) begin
      if (expected_mask[i] && byte'(data >> (8 * i)) != byte'(op.data >> (8 * (i - (op.address & 7))))) begin
        els_fail($sformatf("hart %0d: drain data %016h for %s data %016h", hart, data,
                           op.describe(), op.data));
        break;
      end
    end
    for (int i = 0; i < int'(op.size); i++) begin
      longint unsigned byte_address = op.address + i;
      if (own.exists(byte_address) && !own[byte_address].visible &&
          own[byte_address].value == byte'(op.data >> (8 * i)) && !younger_pending(byte_address)) begin
        own[byte_address].visible  = 1'b1;
        own[byte_address].order = order;
      end
    end
  endfunction

  // A younger committed store of the same byte keeps the byte pending
  function bit younger_pending(longint unsigned address);
    foreach (drain_queue[i]) begin
      if (address >= drain_queue[i].address && address < drain_queue[i].address + drain_queue[i].size) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass
