/* Wrong-path instructions that must leave no trace: stores, loads, register writes and an
   ECALL in the shadow of taken branches, jumps and returns, and behind a loop's back edge. */
#include "case.h"

CASE_START
    la      s0, cells
    li      t1, 1
    li      a1, 11
    li      a2, 22

    /* a taken forward branch over a store and two register writes */
    bnez    t1, shadow_1
    sw      t1, 0(s0)
    li      a1, 99
    addi    a2, a2, 1
shadow_1:
    lw      t0, 0(s0)
    CHECK(t0, 0, 1)
    CHECK(a1, 11, 2)
    CHECK(a2, 22, 3)

    /* a jump over a run of stores of every width */
    j       shadow_2
    sb      t1, 4(s0)
    sh      t1, 6(s0)
    sw      t1, 8(s0)
    sw      t1, 12(s0)
shadow_2:
    lw      t0, 4(s0)
    CHECK(t0, 0, 4)
    lw      t0, 8(s0)
    lw      t2, 12(s0)
    or      t0, t0, t2
    CHECK(t0, 0, 5)

    /* a loop's back edge: the fall-through stores are wrong-path on every pass but the last */
    li      t2, 5
    li      a3, 0
loop_top:
    addi    a3, a3, 1
    addi    t2, t2, -1
    bnez    t2, loop_top
    sw      a3, 16(s0)
    lw      t0, 16(s0)
    CHECK(t0, 5, 6)

    /* a return with stores and a load-use pair in its shadow */
    call    leaf_return
    lw      t0, 20(s0)
    CHECK(t0, 0, 7)
    CHECK(a1, 11, 8)

    /* an ECALL on the wrong path must not end the program */
    beq     t1, t1, shadow_ecall
    ecall
    li      a1, 99
shadow_ecall:
    CHECK(a1, 11, 9)

    /* a taken branch into a wrong path that itself branches and jumps */
    beq     t1, t1, shadow_3
    beq     x0, x0, shadow_fail
    j       shadow_fail
shadow_3:
    bne     t1, x0, shadow_4
shadow_fail:
    li      a0, 99
    j       case_fail
shadow_4:
    CASE_FINISH

leaf_return:
    ret
    sw      t1, 20(s0)
    lw      a1, 0(s0)
    add     a1, a1, a1
    sw      a1, 24(s0)

    .bss
    .balign 4
cells:
    .space  32
