/* Branch-heavy loops: counted and nested loops, every branch condition taken and not
   taken in both directions, a data-dependent loop (Collatz of 27) and taken branches to pc + 4. */
#include "case.h"

CASE_START
    /* sum 1..20 with a backward bne */
    li      t0, 0
    li      t1, 20
sum_loop:
    add     t0, t0, t1
    addi    t1, t1, -1
    bnez    t1, sum_loop
    CHECK(t0, 210, 1)

    /* 6 x 7 nested loop: blt closes the inner loop, bge leaves the outer one forward */
    li      t0, 0
    li      s0, 0
outer_loop:
    li      s1, 0
inner_loop:
    addi    t0, t0, 1
    addi    s1, s1, 1
    li      t2, 7
    blt     s1, t2, inner_loop
    addi    s0, s0, 1
    li      t2, 6
    bge     s0, t2, outer_done
    j       outer_loop
outer_done:
    CHECK(t0, 42, 2)

    /* every condition, signed and unsigned, with a negative operand; a1 = -1, a2 = 1 */
    li      a1, -1
    li      a2, 1
    li      t0, 0
    bltu    a1, a2, cond_fail       /* not taken: all ones is the largest unsigned value */
    addi    t0, t0, 1
    bgeu    a1, a2, cond_1          /* taken */
    addi    t0, t0, 100
cond_1:
    blt     a1, a2, cond_2          /* taken */
    addi    t0, t0, 100
cond_2:
    bge     a1, a2, cond_fail       /* not taken */
    addi    t0, t0, 2
    beq     a1, a1, cond_3          /* taken */
    addi    t0, t0, 100
cond_3:
    bne     a1, a1, cond_fail       /* not taken */
    bne     a1, a2, cond_4          /* taken */
    addi    t0, t0, 100
cond_4:
    beq     a1, a2, cond_fail       /* not taken */
    bge     a2, a1, cond_5          /* taken */
    addi    t0, t0, 100
cond_5:
    bltu    a2, a1, cond_6          /* taken */
    addi    t0, t0, 100
cond_6:
    bgeu    a2, a1, cond_fail       /* not taken */
    bge     a1, a1, cond_7          /* taken: equal */
    addi    t0, t0, 100
cond_7:
    blt     a1, a1, cond_fail       /* not taken: equal */
    addi    t0, t0, 4
    j       cond_done
cond_fail:
    li      t0, -1
cond_done:
    CHECK(t0, 7, 3)

    /* taken branches to pc + 4 do not leave the sequential path */
    li      t0, 0
    beq     x0, x0, seq_1
seq_1:
    addi    t0, t0, 1
    bne     t0, x0, seq_2
seq_2:
    addi    t0, t0, 1
    bgeu    t0, x0, seq_3
seq_3:
    CHECK(t0, 2, 4)

    /* Collatz steps of 27: 111, peak 9232 */
    li      a1, 27
    li      a2, 0
    li      a3, 0
    li      t2, 1
collatz_loop:
    beq     a1, t2, collatz_done
    bltu    a1, a3, collatz_peak_kept
    mv      a3, a1
collatz_peak_kept:
    andi    t0, a1, 1
    bnez    t0, collatz_odd
    srli    a1, a1, 1
    j       collatz_next
collatz_odd:
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 1
collatz_next:
    addi    a2, a2, 1
    j       collatz_loop
collatz_done:
    CHECK(a2, 111, 5)
    CHECK(a3, 9232, 6)

    /* backward loop counting down with a signed bound: -8 .. 7 */
    li      t0, -8
    li      t1, 0
    li      t2, 8
signed_loop:
    addi    t1, t1, 1
    addi    t0, t0, 1
    blt     t0, t2, signed_loop
    CHECK(t1, 16, 7)

    CASE_FINISH
