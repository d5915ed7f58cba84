/* JAL/JALR calls and returns: recursion on a stack, calls through a table of function
   pointers, a jump table, JALR with an offset and with bit 0 set, a tail call, and JAL and
   JALR whose target is pc + 4 (no redirect). */
#include "case.h"

CASE_START
    la      sp, __stack_top

    /* recursive Fibonacci: fib(10) = 55 in 177 calls */
    li      a1, 10
    li      s1, 0
    call    fib
    CHECK(a1, 55, 1)
    CHECK(s1, 177, 2)

    /* calls through function pointers loaded just before the JALR */
    la      s0, func_table
    li      a1, 5
    LREG    t0, 0(s0)
    jalr    ra, 0(t0)               /* add_three */
    LREG    t0, XBYTES(s0)
    jalr    ra, 0(t0)               /* double */
    CHECK(a1, 16, 3)

    /* JALR with a nonzero offset, and with bit 0 of the sum set (JALR clears it) */
    la      t0, add_three
    addi    t0, t0, -8
    jalr    ra, 8(t0)
    la      t0, double
    addi    t0, t0, 1
    jalr    ra, 0(t0)
    CHECK(a1, 38, 4)

    /* a tail call: the outer function jumps to the inner one, which returns to the caller */
    li      a1, 1
    call    tail_outer
    CHECK(a1, 21, 5)

    /* JAL with offset 4 links and stays on the sequential path */
    jal     t1, jal_next
jal_next:
    la      t2, jal_next
    CHECK_SAME(t1, t2, 6)

    /* JALR to its own pc + 4 links and stays on the sequential path */
    la      t0, jalr_next
    jalr    t1, 0(t0)
jalr_next:
    la      t2, jalr_next
    CHECK_SAME(t1, t2, 7)

    /* a jump table of three cases, visited in order */
    li      s1, 0
    li      t1, 0
switch_loop:
    la      t0, jump_table
    slli    t2, t1, XLOG
    add     t0, t0, t2
    LREG    t2, 0(t0)
    jr      t2
case_0:
    addi    s1, s1, 1
    j       switch_next
case_1:
    addi    s1, s1, 10
    j       switch_next
case_2:
    addi    s1, s1, 100
switch_next:
    addi    t1, t1, 1
    li      t2, 3
    blt     t1, t2, switch_loop
    CHECK(s1, 111, 8)

    /* a backward JAL into a loop body: two passes */
    li      t0, 0
back_top:
    addi    t0, t0, 1
    li      t1, 2
    bge     t0, t1, back_done
    jal     x0, back_top
back_done:
    CHECK(t0, 2, 9)

    CASE_FINISH

/* fib: a1 = n in, fib(n) out; s1 counts calls */
fib:
    addi    s1, s1, 1
    li      t0, 2
    blt     a1, t0, fib_base
    addi    sp, sp, -3 * XBYTES
    SREG    ra, 0(sp)
    SREG    a1, XBYTES(sp)
    addi    a1, a1, -1
    call    fib
    SREG    a1, 2 * XBYTES(sp)
    LREG    a1, XBYTES(sp)
    addi    a1, a1, -2
    call    fib
    LREG    t0, 2 * XBYTES(sp)
    add     a1, a1, t0
    LREG    ra, 0(sp)
    addi    sp, sp, 3 * XBYTES
fib_base:
    ret

add_three:
    addi    a1, a1, 3
    ret

double:
    add     a1, a1, a1
    ret

tail_outer:
    addi    a1, a1, 10
    j       tail_inner

tail_inner:
    addi    a1, a1, 10
    ret

    .data
    .balign 8
func_table:
    XWORD   add_three, double
jump_table:
    XWORD   case_0, case_1, case_2
