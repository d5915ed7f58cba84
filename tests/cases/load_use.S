/* Load-use chains: a loaded value used at once, pointer chasing where each load's address
   is the previous load's result, a load feeding a store, a branch and both sources at once. */
#include "case.h"

CASE_START
    /* sum of an array, each element used by the next instruction */
    la      s0, numbers
    li      t0, 0
    li      t1, 8
sum_loop:
    lw      t2, 0(s0)
    add     t0, t0, t2
    addi    s0, s0, 4
    addi    t1, t1, -1
    bnez    t1, sum_loop
    CHECK(t0, 3600, 1)

    /* pointer chase through a linked list: address of each load is the last load's result */
    la      a1, node_a
    li      t0, 0
chase_loop:
    lw      t1, XBYTES(a1)
    add     t0, t0, t1
    LREG    a1, 0(a1)
    bnez    a1, chase_loop
    CHECK(t0, 1111, 2)

    /* load feeding a store, then a load of what was stored */
    la      s0, numbers
    la      s1, scratch
    lw      t0, 4(s0)
    sw      t0, 0(s1)
    lw      t1, 0(s1)
    addi    t1, t1, 1
    CHECK(t1, 201, 3)

    /* load feeding a branch */
    lw      t0, 0(s0)
    li      t1, 100
    bne     t0, t1, chase_fail
    /* load used as both sources */
    lw      t2, 8(s0)
    add     t2, t2, t2
    CHECK(t2, 600, 4)

    /* write-after-write to one register by two loads, then a read */
    lw      a2, 12(s0)
    lw      a2, 16(s0)
    addi    a3, a2, 0
    CHECK(a3, 500, 5)

    /* sign and zero extension in a chain of byte and half loads */
    la      s1, bytes
    lb      t0, 0(s1)
    lbu     t1, 0(s1)
    add     t2, t0, t1
    CHECK(t2, 0xff - 1, 6)
    lh      t0, 2(s1)
    lhu     t1, 2(s1)
    sub     t2, t1, t0
    CHECK(t2, 0x10000, 7)

    /* a load whose value is the next load's offset base */
    la      s1, index_table
    lw      t0, 0(s1)
    add     t0, t0, s1
    lw      t1, 0(t0)
    CHECK(t1, 0x1234, 8)
    j       chase_done
chase_fail:
    li      a0, 99
    j       case_fail
chase_done:
    CASE_FINISH

    .data
    .balign 8
numbers:
    .word   100, 200, 300, 400, 500, 600, 700, 800
node_a:
    XWORD   node_b, 1
node_b:
    XWORD   node_c, 10
node_c:
    XWORD   node_d, 100
node_d:
    XWORD   0, 1000
bytes:
    .byte   0xff, 0x00
    .half   0x8001
index_table:
    .word   8, 0, 0x1234
    .balign 8
scratch:
    .space  16
