/* x0 reads while an instruction writing x0 is outstanding: loads, ALU operations, LUI,
   AUIPC, JAL and JALR with rd = x0, each followed at once by reads of x0. A scoreboard that
   tracked x0 as a destination would stall here; every result must still see zero. */
#include "case.h"

CASE_START
    la      s0, values
    li      t1, 5

    /* a load into x0 waits for memory; the next instructions read x0 */
    lw      x0, 0(s0)
    add     t0, x0, x0
    addi    t2, x0, 7
    CHECK(t0, 0, 1)
    CHECK(t2, 7, 2)

    /* two loads into x0 back to back, then a store of x0 and a load of it */
    lw      x0, 4(s0)
    lw      x0, 8(s0)
    sw      x0, 12(s0)
    lw      t0, 12(s0)
    CHECK(t0, 0, 3)

    /* ALU writes to x0 followed by x0 reads */
    addi    x0, t1, 7
    add     t0, x0, t1
    CHECK(t0, 5, 4)
    lui     x0, 0x12345
    sub     t0, t1, x0
    CHECK(t0, 5, 5)
    auipc   x0, 1
    or      t0, x0, x0
    CHECK(t0, 0, 6)
    xor     x0, t1, t1
    sltu    t0, x0, t1
    CHECK(t0, 1, 7)

    /* a load into x0 followed by a branch on x0 */
    lw      x0, 0(s0)
    bne     x0, x0, x0_fail
    beq     x0, x0, x0_branch_ok
    j       x0_fail
x0_branch_ok:

    /* JAL and JALR with rd = x0, then x0 as a JALR base register */
    jal     x0, x0_jal_ok
    j       x0_fail
x0_jal_ok:
    la      t0, x0_jalr_ok
    jalr    x0, 0(t0)
    j       x0_fail
x0_jalr_ok:
    lw      x0, 4(s0)
    addi    t2, x0, 0
    CHECK(t2, 0, 8)

    /* a load into x0 whose address register is written just before */
    addi    a1, s0, 8
    lw      x0, 0(a1)
    add     a2, x0, a1
    CHECK_SAME(a2, a1, 9)

    /* the stored value is unchanged by the loads into x0 */
    lw      t0, 0(s0)
    CHECK(t0, 0x55, 10)
    j       x0_done
x0_fail:
    li      a0, 99
    j       case_fail
x0_done:
    CASE_FINISH

    .data
    .balign 4
values:
    .word   0x55, 0x66, 0x77, 0x88
