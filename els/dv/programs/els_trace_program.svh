// ============================================================================
// els_trace_program.svh : replay of a reference simulator memory trace
// ============================================================================

class els_trace_word;
  longint unsigned address;
  longint unsigned data;
endclass

class els_trace_program;
  string           path;
  els_op           ops[$];
  els_producers    producers[$];
  longint unsigned expected[$];
  bit              compared[$];
  int unsigned     line_of[$];
  els_trace_word   image[$];
  els_trace_word   final_image[$];
  int unsigned     loads_compared;
  int unsigned     loads_foreign;
  int unsigned     words_foreign;
  int unsigned     mismatches;

  function new(string path);
    this.path = path;
  endfunction

  // --------------------------------------------------------------------------
  // Reading
  // --------------------------------------------------------------------------
  static function bit kind_of(string name, output els_kind_e kind);
    case (name)
      "load":  kind = OP_LOAD;
      "store": kind = OP_STORE;
      "fence": kind = OP_FENCE;
      "amo":   kind = OP_AMO;
      "lr":    kind = OP_LR;
      "sc":    kind = OP_SC;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  static function amo_function_e amo_of(string name);
    case (name)
      "add":   return AMO_ADD;
      "xor":   return AMO_XOR;
      "and":   return AMO_AND;
      "or":    return AMO_OR;
      "min":   return AMO_MIN;
      "max":   return AMO_MAX;
      "minu":  return AMO_MINU;
      "maxu":  return AMO_MAXU;
      default: return AMO_SWAP;
    endcase
  endfunction

  static function int unsigned pc_hash(longint unsigned pc);
    return int'(((pc >> 1) ^ (pc >> 11)) & 64'h3FF);
  endfunction

  // Distances back to the producers, comma-separated, or - for none
  function bit read_distances(string text, int unsigned number, ref int unsigned distances[$]);
    int unsigned start = 0;
    if (text == "-" || text == "") return 1'b1;
    for (int unsigned i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        string field = text.substr(start, i - 1);
        int    distance = field.atoi();
        if (distance <= 0 || $sformatf("%0d", distance) != field) begin
          els_fail($sformatf("%s:%0d: producer distance '%s'", path, number, field));
          return 1'b0;
        end
        distances.push_back(distance);
        start = i + 1;
      end
    end
    return 1'b1;
  endfunction

  function bit read_word(string text, int unsigned number, ref els_trace_word words[$]);
    string         tag;
    els_trace_word word = new();
    if ($sscanf(text, "%s %h %h", tag, word.address, word.data) != 3) begin
      els_fail($sformatf("%s:%0d: expected an address and data", path, number));
      return 1'b0;
    end
    words.push_back(word);
    return 1'b1;
  endfunction

  function bit read_operation(string text, int unsigned number);
    string           kind_name;
    string           amo_name;
    int unsigned     size;
    int unsigned     is_signed;
    int unsigned     fp_word;
    longint unsigned address;
    longint unsigned value;
    longint unsigned data;
    longint unsigned base;
    int              immediate;
    int unsigned     target;
    longint unsigned pc;
    int unsigned     predecessor;
    int unsigned     successor;
    int unsigned     aq;
    int unsigned     rl;
    string           address_from;
    string           data_from;
    int              fields;
    els_op           op = new();
    els_producers    sources = new();

    address_from = "-";
    data_from    = "-";
    fields = $sscanf(text, "%s %d %d %d %h %h %h %h %d %d %h %h %h %s %d %d %s %s", kind_name,
                     size, is_signed, fp_word, address, value, data, base, immediate, target, pc,
                     predecessor, successor, amo_name, aq, rl, address_from, data_from);
    if ((fields != 16 && fields != 18) || !kind_of(kind_name, op.kind)) begin
      els_fail($sformatf("%s:%0d: not a trace line: %s", path, number, text));
      return 1'b0;
    end
    if (!read_distances(address_from, number, sources.address) ||
        !read_distances(data_from, number, sources.data)) begin
      return 1'b0;
    end

    op.size        = size;
    op.is_signed   = is_signed[0];
    op.fp_word     = fp_word[0];
    op.address     = address;
    op.data        = data;
    op.base        = base;
    op.immediate   = immediate;
    op.destination = (target == 0) ? 1 : target;
    op.pc_hash     = pc_hash(pc);
    op.predecessor = 4'(predecessor);
    op.successor   = 4'(successor);
    op.amo         = amo_of(amo_name);
    op.aq          = aq[0];
    op.rl          = rl[0];

    // The program's own base and offset give the address, except for a fence
    if (op.kind != OP_FENCE && base + longint'(immediate) != address) begin
      els_fail($sformatf("%s:%0d: base %0h and offset %0d do not give %0h", path, number, base,
                         immediate, address));
      return 1'b0;
    end

    // A store-conditional result depends on the memory side's answer
    ops.push_back(op);
    producers.push_back((sources.address.size() != 0 || sources.data.size() != 0) ? sources : null);
    expected.push_back(value);
    compared.push_back(target != 0 && op.kind inside {OP_LOAD, OP_LR, OP_AMO});
    line_of.push_back(number);
    return 1'b1;
  endfunction

  function bit read();
    bit          good = 1'b1;
    int          file;
    int unsigned number = 0;
    string       text;
    string       tag;

    file = $fopen(path, "r");
    if (file == 0) begin
      els_fail($sformatf("cannot open the trace %s", path));
      return 1'b0;
    end
    while ($fgets(text, file) > 0) begin
      number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      void'($sscanf(text, "%s", tag));
      if (tag == "image") begin
        good = read_word(text, number, image);
      end else if (tag == "final") begin
        good = read_word(text, number, final_image);
      end else begin
        good = read_operation(text, number);
      end
      if (!good) break;
    end
    $fclose(file);
    if (good && ops.size() == 0) begin
      els_fail($sformatf("the trace %s holds no operation", path));
      good = 1'b0;
    end
    return good;
  endfunction

  // --------------------------------------------------------------------------
  // Start of the run
  // --------------------------------------------------------------------------
  // The image holds every doubleword the program touches, so the memory and
  // its byte histories start exactly where the reference simulator started.
  function void preload(els_coherent_memory memory);
    foreach (image[i]) begin
      for (int unsigned offset = 0; offset < 8; offset++) begin
        longint unsigned address = image[i].address + offset;
        els_write_record record = new();
        els_write_record records[$];
        record.order = 0;
        record.cycle = 0;
        record.hart  = -1;
        record.value = byte'(image[i].data >> (8 * offset));
        memory.bytes[address] = record.value;
        records.push_back(record);
        memory.history[address] = records;
      end
    end
  endfunction

  function void feed(els_program source);
    foreach (ops[i]) source.add(ops[i], producers[i]);
  endfunction

  // --------------------------------------------------------------------------
  // End of the run
  // --------------------------------------------------------------------------
  // Bytes that another hart or agent wrote during the run hold values the
  // reference simulator never saw, so only the perform-window checker judges
  // the loads of them.
  function bit foreign(els_coherent_memory memory, longint unsigned address, int unsigned size,
                       int unsigned hart);
    for (longint unsigned byte_address = address; byte_address < address + size; byte_address++) begin
      if (!memory.history.exists(byte_address)) continue;
      foreach (memory.history[byte_address][i]) begin
        int writer = memory.history[byte_address][i].hart;
        if (writer >= 0 && writer != int'(hart)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void check(els_core core, els_coherent_memory memory);
    foreach (ops[position]) begin
      els_op committed;
      if (!core.last_instance.exists(position) || core.last_instance[position].commit_cycle == 0) begin
        els_fail($sformatf("%s:%0d: %s never committed", path, line_of[position],
                           ops[position].describe()));
        mismatches++;
        break;
      end
      if (!compared[position]) continue;
      committed = core.last_instance[position];
      if (foreign(memory, ops[position].address, ops[position].size, core.hart)) begin
        loads_foreign++;
        continue;
      end
      loads_compared++;
      if (committed.value != expected[position]) begin
        els_fail($sformatf("%s:%0d: %s committed %016h, expected %016h", path,
                           line_of[position], committed.describe(), committed.value,
                           expected[position]));
        mismatches++;
      end
    end

    foreach (final_image[i]) begin
      longint unsigned seen = memory.read_word(final_image[i].address);
      if (foreign(memory, final_image[i].address, 8, core.hart)) begin
        words_foreign++;
        continue;
      end
      if (seen != final_image[i].data) begin
        els_fail($sformatf("%s: doubleword %0h holds %016h at the end, expected %016h", path,
                           final_image[i].address, seen, final_image[i].data));
        mismatches++;
      end
    end
    $display("program %s: %0d operations, %0d load values compared, %0d doublewords, %0d mismatches, %0d loads and %0d doublewords written by others",
             path, ops.size(), loads_compared, final_image.size() - words_foreign, mismatches,
             loads_foreign, words_foreign);
  endfunction
endclass
