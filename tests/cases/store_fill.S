/* Runs of stores and branches behind loads: each load's value is not needed for many
   instructions, so a three-stage core fills its scoreboard with stores and not-taken
   branches (neither has a destination) while the load waits. */
#include "case.h"

CASE_START
    la      s0, source
    la      s1, sink
    li      t0, 0                   /* running sum of the loaded values */
    li      t1, 1                   /* store data, independent of the loads */
    li      t2, 2
    li      a4, 6                   /* iterations */
fill_loop:
    lw      a1, 0(s0)
    sw      t1, 0(s1)
    sw      t2, 4(s1)
    bne     t1, t1, fill_fail
    sw      t1, 8(s1)
    beq     t1, t2, fill_fail
    sw      t2, 12(s1)
    sw      t1, 16(s1)
    blt     t2, t1, fill_fail
    sw      t2, 20(s1)
    sb      t1, 24(s1)
    bltu    t2, t1, fill_fail
    sh      t2, 26(s1)
    sw      t1, 28(s1)
    add     t0, t0, a1              /* the first use of the load, far behind it */
    lw      a2, 4(s0)
    lw      a3, 8(s0)               /* a second load behind the first, into another register */
    sw      t1, 32(s1)
    bge     t1, t2, fill_fail
    sw      t2, 36(s1)
    add     t0, t0, a2
    add     t0, t0, a3
    addi    s0, s0, 12
    addi    s1, s1, 40
    addi    t1, t1, 2
    addi    t2, t2, 2
    addi    a4, a4, -1
    bnez    a4, fill_loop
    /* 18 words 1..18 summed */
    CHECK(t0, 171, 1)

    /* read the sink back: the last iteration stored t1 = 11, t2 = 12 */
    addi    s1, s1, -40
    lw      a1, 0(s1)
    CHECK(a1, 11, 2)
    lw      a1, 36(s1)
    CHECK(a1, 12, 3)
    lbu     a1, 24(s1)
    CHECK(a1, 11, 4)
    lhu     a1, 26(s1)
    CHECK(a1, 12, 5)
    /* every word of the first record: 1+2+1+2+1+2+(1 | 2 << 16)+1+1+2 */
    la      s1, sink
    li      t0, 0
    li      a4, 10
sum_loop:
    lw      a1, 0(s1)
    add     t0, t0, a1
    addi    s1, s1, 4
    addi    a4, a4, -1
    bnez    a4, sum_loop
    CHECK(t0, 0x2000e, 6)

    /* back-to-back stores (t1 = 13, t2 = 14 now), then a burst of loads used in reverse order */
    la      s1, sink
    sw      t1, 0(s1)
    sw      t2, 4(s1)
    sw      t1, 8(s1)
    sw      t2, 12(s1)
    lw      a1, 0(s1)
    lw      a2, 4(s1)
    lw      a3, 8(s1)
    lw      a4, 12(s1)
    add     t0, a4, a3
    add     t0, t0, a2
    add     t0, t0, a1
    CHECK(t0, 54, 7)
    j       fill_done
fill_fail:
    li      a0, 99
    j       case_fail
fill_done:
    CASE_FINISH

    .data
    .balign 4
source:
    .word   1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18
    .bss
    .balign 4
sink:
    .space  6 * 40
