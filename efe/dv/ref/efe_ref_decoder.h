/* ========================================================================== */
/* efe_ref_decoder.h : reference decoder fields and entry points              */
/* ========================================================================== */

#ifndef EFE_REF_DECODER_H
#define EFE_REF_DECODER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* Micro-op fields                                                            */
/* -------------------------------------------------------------------------- */
/* Registers are 7-bit register_t values: class in bits 6:5, number in 4:0 */
typedef struct {
  unsigned unit;
  unsigned op;
  unsigned word;
  unsigned size;
  unsigned unsigned_op;
  unsigned double_op;
  unsigned rounding;
  unsigned ordering;
  unsigned destination;
  unsigned source1;
  unsigned source2;
  unsigned source3;
  unsigned use_immediate;
  uint32_t immediate;
  unsigned branch_kind;
  unsigned compressed;
  unsigned offset;
  int      illegal;
} efe_ref_uop_t;

/* -------------------------------------------------------------------------- */
/* Entry points                                                               */
/* -------------------------------------------------------------------------- */
int efe_ref_decode_fields(int bits, long long pc, int window_bytes, efe_ref_uop_t *uop);
int efe_ref_uop_width(int window_bytes);

#ifdef __cplusplus
}
#endif

#endif
