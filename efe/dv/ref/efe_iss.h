/* ========================================================================== */
/* efe_iss.h : C prototypes of the instruction-set model                      */
/* ========================================================================== */

#ifndef EFE_ISS_H
#define EFE_ISS_H

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------------------------- */
/* State and memory                                                           */
/* -------------------------------------------------------------------------- */
int       efe_iss_reset(long long pc, int privilege);
void      efe_iss_clear_memory(void);
int       efe_iss_load_image(const char *path);
long long efe_iss_entry(void);
long long efe_iss_tohost(void);
void      efe_iss_set_tohost(long long address);
void      efe_iss_write_byte(long long address, int value);
int       efe_iss_read_byte(long long address);
long long efe_iss_read_doubleword(long long address);

/* -------------------------------------------------------------------------- */
/* Translation                                                                */
/* -------------------------------------------------------------------------- */
int       efe_iss_add_region(long long base, long long size);
void      efe_iss_map_page(long long virtual_address, long long physical_address, int permissions);
void      efe_iss_unmap_page(long long virtual_address);
void      efe_iss_set_access_fault(long long physical_address, int fault);
int       efe_iss_translate(long long virtual_address, int privilege, int access,
                            long long *physical_address);

/* -------------------------------------------------------------------------- */
/* Execution                                                                  */
/* -------------------------------------------------------------------------- */
int       efe_iss_step(long long *pc, int *bits, int *length, long long *next_pc, int *kind,
                       int *taken, long long *target, int *trap, long long *cause,
                       long long *trap_value);
long long efe_iss_interrupt(int cause);
long long efe_iss_pc(void);
void      efe_iss_set_pc(long long pc);
int       efe_iss_privilege(void);
long long efe_iss_get_register(int index);
void      efe_iss_set_register(int index, long long value);
long long efe_iss_get_csr(int number);
void      efe_iss_set_csr(int number, long long value);
void      efe_iss_set_privilege(int privilege);
int       efe_iss_exit_code(void);
long long efe_iss_instret(void);
int       efe_iss_probe(int bits, int *integer_reads, int *integer_writes, int *fp_reads,
                        int *fp_writes);

#ifdef __cplusplus
}
#endif

#endif
