/* A load-use hazard right after a misprediction while wrong-path entries still hold slots:
   a slow load lets a taken branch and a run of wrong-path instructions issue behind it;
   at the branch target a load is used at once, and the wrong-path entries write the very
   registers that the right path reads. */
#include "case.h"

CASE_START
    la      s0, table
    li      a1, 0
    li      a2, 0
    li      a3, 0
    li      a4, 0
    li      t2, 4                   /* iterations */
mlu_loop:
    lw      t0, 0(s0)               /* slow load: the branch behind it does not depend on it */
    beq     t2, t2, mlu_target      /* always taken: predicted pc + 4, redirected in execute */
    lw      a3, 12(s0)              /* wrong path to the target: independent instructions that */
    addi    a2, x0, 100             /* issue while the load waits and fill the scoreboard, */
    sw      t2, 12(s0)              /* writing registers and memory the right path reads */
    lw      a4, 12(s0)
    addi    t1, t2, 1
    sw      t2, 8(s0)
    lw      a2, 0(s0)
mlu_target:
    lw      a3, 4(s0)               /* right path: a load used by the next instruction */
    add     a4, a4, a3
    add     a4, a4, t0
    lw      a2, 8(s0)
    add     a1, a1, a2
    addi    t2, t2, -1
    bnez    t2, mlu_loop
    /* a4 = 4 * (20 + 10), a1 = 4 * 30 */
    CHECK(a4, 120, 1)
    CHECK(a1, 120, 2)
    /* the wrong-path stores never reached memory */
    lw      t1, 12(s0)
    CHECK(t1, 77, 3)

    /* a JAL misprediction followed by a load feeding a load */
    la      s1, chain
    jal     x0, jal_target
    lw      s1, 0(s1)
    lw      s1, 0(s1)
jal_target:
    LREG    a2, 0(s1)
    LREG    a3, 0(a2)
    CHECK(a3, 4242, 4)

    /* a mispredicted return followed by a load whose base is the loaded pointer */
    call    leaf
    LREG    a2, 0(s1)
    lw      a4, XBYTES(a2)
    CHECK(a4, 31, 5)
    CASE_FINISH

leaf:
    ret
    lw      a2, 0(s1)               /* wrong path behind the return */
    addi    a2, a2, 1

    .data
    .balign 8
table:
    .word   10, 20, 30, 77
chain:
    XWORD   chain_next
chain_next:
    XWORD   4242, 31
