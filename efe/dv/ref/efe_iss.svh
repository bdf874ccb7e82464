// ============================================================================
// efe_iss.svh : DPI-C imports of the instruction-set model
// ============================================================================

`ifndef EFE_ISS_SVH
`define EFE_ISS_SVH

// ----------------------------------------------------------------------------
// State and memory
// ----------------------------------------------------------------------------
import "DPI-C" function int efe_iss_reset(input longint pc, input int privilege);
import "DPI-C" function void efe_iss_clear_memory();
import "DPI-C" function int efe_iss_load_image(input string path);
import "DPI-C" function longint efe_iss_entry();
import "DPI-C" function longint efe_iss_tohost();
import "DPI-C" function void efe_iss_set_tohost(input longint address);
import "DPI-C" function void efe_iss_write_byte(input longint address, input int value);
import "DPI-C" function int efe_iss_read_byte(input longint address);
import "DPI-C" function longint efe_iss_read_doubleword(input longint address);

// ----------------------------------------------------------------------------
// Translation
// ----------------------------------------------------------------------------
import "DPI-C" function int efe_iss_add_region(input longint base, input longint size);
import "DPI-C" function void efe_iss_map_page(input longint virtual_address,
                                              input longint physical_address,
                                              input int permissions);
import "DPI-C" function void efe_iss_unmap_page(input longint virtual_address);
import "DPI-C" function void efe_iss_set_access_fault(input longint physical_address,
                                                      input int fault);
import "DPI-C" function int efe_iss_translate(input longint virtual_address, input int privilege,
                                              input int access, output longint physical_address);

// ----------------------------------------------------------------------------
// Execution
// ----------------------------------------------------------------------------
// A step returns 1 once the program has written its exit status to tohost.
// An instruction that traps commits nothing: trap is 1, cause and trap_value
// hold the exception and mtval or stval, and next_pc is the handler. The
// bits of a fetch that faulted on its second half hold the first half.
import "DPI-C" function int efe_iss_step(output longint pc, output int bits, output int length,
                                         output longint next_pc, output int kind,
                                         output int taken, output longint target,
                                         output int trap, output longint cause,
                                         output longint trap_value);
import "DPI-C" function longint efe_iss_interrupt(input int cause);
import "DPI-C" function longint efe_iss_pc();
import "DPI-C" function void efe_iss_set_pc(input longint pc);
import "DPI-C" function int efe_iss_privilege();
import "DPI-C" function longint efe_iss_get_register(input int index);
import "DPI-C" function void efe_iss_set_register(input int index, input longint value);
import "DPI-C" function longint efe_iss_get_csr(input int number);
import "DPI-C" function void efe_iss_set_csr(input int number, input longint value);
import "DPI-C" function void efe_iss_set_privilege(input int privilege);
import "DPI-C" function int efe_iss_exit_code();
import "DPI-C" function longint efe_iss_instret();
import "DPI-C" function int efe_iss_probe(input int bits, output int integer_reads,
                                          output int integer_writes, output int fp_reads,
                                          output int fp_writes);

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
// Step kinds, which differ from branch_kind_e: an indirect call is kept
// apart from a direct one
localparam int EFE_ISS_KIND_NONE          = 0;
localparam int EFE_ISS_KIND_CONDITIONAL   = 1;
localparam int EFE_ISS_KIND_JUMP          = 2;
localparam int EFE_ISS_KIND_CALL          = 3;
localparam int EFE_ISS_KIND_RETURN        = 4;
localparam int EFE_ISS_KIND_INDIRECT      = 5;
localparam int EFE_ISS_KIND_INDIRECT_CALL = 6;

// Page permissions of efe_iss_map_page, used in S and U modes once satp
// selects a translation mode
localparam int EFE_ISS_PAGE_READ          = 'h1;
localparam int EFE_ISS_PAGE_WRITE         = 'h2;
localparam int EFE_ISS_PAGE_EXECUTE       = 'h4;
localparam int EFE_ISS_PAGE_USER          = 'h8;

// Accesses and translation answers
localparam int EFE_ISS_ACCESS_FETCH       = 0;
localparam int EFE_ISS_ACCESS_LOAD        = 1;
localparam int EFE_ISS_ACCESS_STORE       = 2;
localparam int EFE_ISS_FAULT_NONE         = 0;
localparam int EFE_ISS_FAULT_PAGE         = 1;
localparam int EFE_ISS_FAULT_ACCESS       = 2;

`endif
