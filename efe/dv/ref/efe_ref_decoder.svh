// ============================================================================
// efe_ref_decoder.svh : DPI-C imports of the reference decoder
// ============================================================================

`ifndef EFE_REF_DECODER_SVH
`define EFE_REF_DECODER_SVH

// ----------------------------------------------------------------------------
// Decode
// ----------------------------------------------------------------------------
// The micro-op comes packed as efe_pkg::uop_t of the build whose fetch window
// is window_bytes, and the result is 1 for an illegal encoding. Bits 31:16 of
// a compressed encoding are ignored.
import "DPI-C" function int efe_ref_decode(input int bits, input longint pc,
                                           input int window_bytes,
                                           output bit [efe_pkg::UOP_W-1:0] uop);
import "DPI-C" function int efe_ref_uop_width(input int window_bytes);

`endif
