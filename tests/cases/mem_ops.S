/* Loads and stores of every width: byte order, sign and zero extension, negative offsets,
   partial stores into a word, and at XLEN 64 LD, SD and LWU. */
#include "case.h"

CASE_START
    la      s0, pattern
    /* little-endian byte order of the word 0x80c1e2f3 */
    lbu     t0, 0(s0)
    CHECK(t0, 0xf3, 1)
    lbu     t0, 3(s0)
    CHECK(t0, 0x80, 2)
    lb      t0, 3(s0)
    CHECK(t0, -128, 3)
    lb      t0, 1(s0)
    CHECK(t0, -30, 4)
    lh      t0, 2(s0)
    CHECK(t0, -32575, 5)
    lhu     t0, 2(s0)
    CHECK(t0, 0x80c1, 6)
    lh      t0, 4(s0)
    CHECK(t0, 0x1234, 7)
    lw      t0, 0(s0)
    CHECK(t0, -0x7f3e1d0d, 8)

    /* negative offsets from a base past the data */
    addi    s1, s0, 8
    lw      t0, -4(s1)
    CHECK(t0, 0x56781234, 9)
    lbu     t0, -8(s1)
    CHECK(t0, 0xf3, 10)

    /* partial stores assemble a word */
    la      s1, scratch
    li      t1, 0x11
    sb      t1, 0(s1)
    li      t1, 0x22
    sb      t1, 1(s1)
    li      t1, 0x4433
    sh      t1, 2(s1)
    lw      t0, 0(s1)
    CHECK(t0, 0x44332211, 11)
    /* a store of the low byte only, whatever is above it */
    li      t1, -1
    sb      t1, 0(s1)
    lw      t0, 0(s1)
    CHECK(t0, 0x443322ff, 12)
    /* a half-word store over the top half */
    li      t1, 0x12345678
    sh      t1, 2(s1)
    lw      t0, 0(s1)
    CHECK(t0, 0x567822ff, 13)
    /* a store then a load of a different width of the same bytes */
    sw      t1, 4(s1)
    lhu     t0, 6(s1)
    CHECK(t0, 0x1234, 14)
    lb      t0, 4(s1)
    CHECK(t0, 0x78, 15)

#if __riscv_xlen == 64
    ld      t0, 0(s0)
    li      t1, 0x5678123480c1e2f3
    CHECK_SAME(t0, t1, 16)
    lwu     t0, 0(s0)
    li      t1, 0x80c1e2f3
    CHECK_SAME(t0, t1, 17)
    lw      t0, 0(s0)
    li      t1, -0x7f3e1d0d
    CHECK_SAME(t0, t1, 18)
    li      t1, 0x0123456789abcdef
    sd      t1, 8(s1)
    ld      t0, 8(s1)
    CHECK_SAME(t0, t1, 19)
    lwu     t0, 12(s1)
    CHECK(t0, 0x01234567, 20)
    lw      t0, 8(s1)
    li      t1, -0x76543211
    CHECK_SAME(t0, t1, 21)
#endif

    /* a word copy loop through a register, checked by a sum */
    la      s0, pattern
    la      s1, copy
    li      t2, 4
    li      a1, 0
copy_loop:
    lw      t0, 0(s0)
    sw      t0, 0(s1)
    lw      t1, 0(s1)
    add     a1, a1, t1
    addi    s0, s0, 4
    addi    s1, s1, 4
    addi    t2, t2, -1
    bnez    t2, copy_loop
    /* the sum of the four words as signed 32-bit values; the same at both XLENs */
    CHECK(a1, 0x5739f527, 22)

    CASE_FINISH

    .data
    .balign 8
pattern:
    .word   0x80c1e2f3, 0x56781234, 0x00000001, 0x7fffffff
    .balign 8
scratch:
    .space  16
copy:
    .space  16
