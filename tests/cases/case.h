/* Shared macros for the test programs: XLEN-neutral register loads and stores, and the
   check and end sequence. a0 (x10) ends 0 on pass, else the number of the failing check;
   a5 (x15) is the checks' scratch. Programs use x1..x15 only, so NREGS = 16 decodes them all. */
#if __riscv_xlen == 64
#define LREG ld
#define SREG sd
#define XBYTES 8
#define XWORD .dword
#define XLOG 3
#define XLEN_PICK(v32, v64) v64
#else
#define LREG lw
#define SREG sw
#define XBYTES 4
#define XWORD .word
#define XLOG 2
#define XLEN_PICK(v32, v64) v32
#endif

#define CASE_START .section .text.init, "ax"; .globl _start; _start:

/* a0 takes the check's number before the compare so a failing run names the check. */
#define CHECK(reg, value, code) li a5, value; li a0, code; bne reg, a5, case_fail

#define CHECK_SAME(reg, other, code) li a0, code; bne reg, other, case_fail

/* The program ends with ECALL; a0 = 0 when every check passed. */
#define CASE_FINISH li a0, 0; case_fail: ecall
