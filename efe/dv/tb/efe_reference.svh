// ============================================================================
// efe_reference.svh : instruction bytes, control transfers and expected fields
// ============================================================================

// ----------------------------------------------------------------------------
// Addresses
// ----------------------------------------------------------------------------
function automatic bit efe_canonical(pc_t pc);
  return pc[PC_W-1:VA_BITS-1] == '0 || pc[PC_W-1:VA_BITS-1] == '1;
endfunction

function automatic offset_t efe_offset(pc_t pc);
  return offset_t'(pc[WINDOW_SHIFT-1:1]);
endfunction

function automatic pc_t efe_window(pc_t pc);
  return {pc[PC_W-1:WINDOW_SHIFT], {WINDOW_SHIFT{1'b0}}};
endfunction

// The memory side's answer for one window, as fault_e
function automatic fault_e efe_window_fault(pc_t address, privilege_e privilege,
                                            output longint physical);
  int fault;
  physical = 0;
  if (!efe_canonical(address)) return FAULT_PAGE;
  fault = efe_iss_translate(longint'(efe_window(address)), int'(privilege),
                            EFE_ISS_ACCESS_FETCH, physical);
  if (fault == EFE_ISS_FAULT_PAGE) return FAULT_PAGE;
  if (fault == EFE_ISS_FAULT_ACCESS) return FAULT_ACCESS;
  return FAULT_NONE;
endfunction

function automatic logic [15:0] efe_read_half(longint physical);
  return {8'(efe_iss_read_byte(physical + 1)), 8'(efe_iss_read_byte(physical))};
endfunction

// ----------------------------------------------------------------------------
// Instruction at a PC as fetch sees it
// ----------------------------------------------------------------------------
class efe_fetched;
  pc_t         pc;
  exception_e  exception;
  pc_t         fault_address;
  logic [31:0] bits;
  int          length;
endclass

function automatic efe_fetched efe_fetch_instruction(pc_t pc, privilege_e privilege);
  efe_fetched  fetched = new();
  fault_e      fault;
  longint      physical;
  logic [15:0] low;
  logic [15:0] high;
  pc_t         second;

  fetched.pc        = pc;
  fetched.exception = EXCEPTION_NONE;
  fetched.bits      = '0;
  fetched.length    = 2;

  fault = efe_window_fault(pc, privilege, physical);
  if (fault != FAULT_NONE) begin
    fetched.exception     = (fault == FAULT_PAGE) ? EXCEPTION_PAGE : EXCEPTION_ACCESS;
    fetched.fault_address = pc;
    return fetched;
  end
  physical = physical + longint'(pc[WINDOW_SHIFT-1:0]);
  low      = efe_read_half(physical);
  if (low[1:0] != 2'b11) begin
    fetched.bits = {16'h0, low};
    return fetched;
  end

  fetched.length = 4;
  second         = pc + 64'd2;
  if (efe_window(second) == efe_window(pc)) begin
    high = efe_read_half(physical + 2);
  end else begin
    fault = efe_window_fault(second, privilege, physical);
    if (fault != FAULT_NONE) begin
      fetched.exception     = (fault == FAULT_PAGE) ? EXCEPTION_PAGE : EXCEPTION_ACCESS;
      fetched.fault_address = second;
      return fetched;
    end
    high = efe_read_half(physical);
  end
  fetched.bits = {high, low};
  return fetched;
endfunction

// ----------------------------------------------------------------------------
// Control transfers, from the ISA manual
// ----------------------------------------------------------------------------
class efe_control;
  branch_kind_e kind;
  bit           direct;
  pc_t          offset;
endclass

function automatic bit efe_link(logic [4:0] register);
  return register == 5'd1 || register == 5'd5;
endfunction

function automatic efe_control efe_control_of(logic [31:0] bits, int length);
  efe_control  control = new();
  logic [4:0]  rd;
  logic [4:0]  rs1;
  logic [15:0] c;

  control.kind   = KIND_NONE;
  control.direct = 1'b0;
  control.offset = '0;

  if (length == 4) begin
    rd  = bits[11:7];
    rs1 = bits[19:15];
    case (bits[6:0])
      7'h63: begin
        if (bits[14:13] != 2'b01) begin
          control.kind   = KIND_CONDITIONAL;
          control.direct = 1'b1;
          control.offset = pc_t'(signed'({bits[31], bits[7], bits[30:25], bits[11:8], 1'b0}));
        end
      end
      7'h6F: begin
        control.kind   = efe_link(rd) ? KIND_CALL : KIND_JUMP;
        control.direct = 1'b1;
        control.offset = pc_t'(signed'({bits[31], bits[19:12], bits[20], bits[30:21], 1'b0}));
      end
      7'h67: begin
        if (bits[14:12] == 3'b000) begin
          if (efe_link(rd)) control.kind = KIND_CALL;
          else if (efe_link(rs1)) control.kind = KIND_RETURN;
          else control.kind = KIND_INDIRECT;
        end
      end
      default: ;
    endcase
    return control;
  end

  c = bits[15:0];
  if (c[1:0] == 2'b01 && c[15:13] == 3'b101) begin
    control.kind   = KIND_JUMP;
    control.direct = 1'b1;
    control.offset = pc_t'(signed'({c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0}));
  end else if (c[1:0] == 2'b01 && c[15:14] == 2'b11) begin
    control.kind   = KIND_CONDITIONAL;
    control.direct = 1'b1;
    control.offset = pc_t'(signed'({c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0}));
  end else if (c[1:0] == 2'b10 && c[15:13] == 3'b100 && c[6:2] == 5'd0 && c[11:7] != 5'd0) begin
    if (c[12]) control.kind = KIND_CALL;
    else if (efe_link(c[11:7])) control.kind = KIND_RETURN;
    else control.kind = KIND_INDIRECT;
  end
  return control;
endfunction

// ----------------------------------------------------------------------------
// Flushing instructions
// ----------------------------------------------------------------------------
typedef enum int {
  FLUSH_NONE,
  FLUSH_RETURN,
  FLUSH_FENCE_I,
  FLUSH_SFENCE,
  FLUSH_SATP
} efe_flush_kind_e;

function automatic efe_flush_kind_e efe_flush_kind(logic [31:0] bits, int length);
  logic [11:0] csr;
  logic [2:0]  funct3;
  if (length != 4) return FLUSH_NONE;
  if (bits == 32'h3020_0073 || bits == 32'h1020_0073) return FLUSH_RETURN;
  if (bits[6:0] == 7'h0F && bits[14:12] == 3'b001) return FLUSH_FENCE_I;
  if (bits[6:0] == 7'h73 && bits[31:25] == 7'b000_1001 && bits[14:7] == '0) return FLUSH_SFENCE;
  funct3 = bits[14:12];
  csr    = bits[31:20];
  if (bits[6:0] == 7'h73 && funct3 != 3'b000 && funct3 != 3'b100 && csr == 12'h180) begin
    // CSRRS and CSRRC with a zero source leave satp unwritten
    if (funct3[1:0] == 2'b01 || bits[19:15] != 5'd0) return FLUSH_SATP;
  end
  return FLUSH_NONE;
endfunction

// ----------------------------------------------------------------------------
// Expected micro-op fields
// ----------------------------------------------------------------------------
class efe_expected;
  exception_e exception;
  pc_t        exception_value;
  uop_t       uop;
endclass

function automatic efe_expected efe_expect(efe_fetched fetched);
  efe_expected         expected = new();
  logic [UOP_W-1:0]    packed_uop;
  int                  illegal;

  expected.uop             = '0;
  expected.uop.offset      = efe_offset(fetched.pc);
  expected.exception       = fetched.exception;
  expected.exception_value = '0;
  if (fetched.exception != EXCEPTION_NONE) begin
    expected.exception_value = fetched.fault_address;
    return expected;
  end

  illegal      = efe_ref_decode(int'(fetched.bits), longint'(fetched.pc), WINDOW_BYTES,
                                packed_uop);
  expected.uop = uop_t'(packed_uop);
  if (illegal != 0) begin
    expected.exception       = EXCEPTION_ILLEGAL;
    expected.exception_value = (fetched.length == 2) ? pc_t'(fetched.bits[15:0])
                                                     : pc_t'(fetched.bits);
  end
  return expected;
endfunction

// Fields that differ, for the failure message
function automatic string efe_uop_difference(uop_t seen, uop_t want);
  string text = "";
  if (seen.unit != want.unit) text = {text, $sformatf(" unit %0d/%0d", seen.unit, want.unit)};
  if (seen.op != want.op) text = {text, $sformatf(" op %0d/%0d", seen.op, want.op)};
  if (seen.word != want.word) text = {text, $sformatf(" word %0d/%0d", seen.word, want.word)};
  if (seen.size != want.size) text = {text, $sformatf(" size %0d/%0d", seen.size, want.size)};
  if (seen.unsigned_op != want.unsigned_op) begin
    text = {text, $sformatf(" unsigned %0d/%0d", seen.unsigned_op, want.unsigned_op)};
  end
  if (seen.double_op != want.double_op) begin
    text = {text, $sformatf(" double %0d/%0d", seen.double_op, want.double_op)};
  end
  if (seen.rounding != want.rounding) begin
    text = {text, $sformatf(" rounding %0d/%0d", seen.rounding, want.rounding)};
  end
  if (seen.ordering != want.ordering) begin
    text = {text, $sformatf(" ordering %0d/%0d", seen.ordering, want.ordering)};
  end
  if (seen.destination != want.destination) begin
    text = {text, $sformatf(" destination 0x%0h/0x%0h", seen.destination, want.destination)};
  end
  if (seen.source1 != want.source1) begin
    text = {text, $sformatf(" source1 0x%0h/0x%0h", seen.source1, want.source1)};
  end
  if (seen.source2 != want.source2) begin
    text = {text, $sformatf(" source2 0x%0h/0x%0h", seen.source2, want.source2)};
  end
  if (seen.source3 != want.source3) begin
    text = {text, $sformatf(" source3 0x%0h/0x%0h", seen.source3, want.source3)};
  end
  if (seen.use_immediate != want.use_immediate) begin
    text = {text, $sformatf(" use_immediate %0d/%0d", seen.use_immediate, want.use_immediate)};
  end
  if (seen.immediate != want.immediate) begin
    text = {text, $sformatf(" immediate 0x%0h/0x%0h", seen.immediate, want.immediate)};
  end
  if (seen.branch_kind != want.branch_kind) begin
    text = {text, $sformatf(" kind %0d/%0d", seen.branch_kind, want.branch_kind)};
  end
  if (seen.compressed != want.compressed) begin
    text = {text, $sformatf(" compressed %0d/%0d", seen.compressed, want.compressed)};
  end
  if (seen.offset != want.offset) begin
    text = {text, $sformatf(" offset %0d/%0d", seen.offset, want.offset)};
  end
  return text;
endfunction

// ----------------------------------------------------------------------------
// Next PC that a delivered micro-op's prediction implies
// ----------------------------------------------------------------------------
function automatic pc_t efe_predicted_next(delivered_uop_t slot);
  if (slot.branch && slot.record.predicted_taken) return slot.record.predicted_target;
  return slot.pc + (slot.uop.compressed ? 64'd2 : 64'd4);
endfunction
