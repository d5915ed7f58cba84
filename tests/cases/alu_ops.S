/* Every RV32I/RV64I ALU operation, LUI, AUIPC and FENCE on fixed operands, checked
   against values worked out at each XLEN; at XLEN 64 also the word (W) operations. */
#include "case.h"

CASE_START
    li      a1, 0x12345678
    li      a2, -0x0fedcba9
    li      a3, 5
    li      a4, 36
    add     t0, a1, a2
    CHECK(t0, XLEN_PICK(38177487, 38177487), 1)
    sub     t0, a1, a2
    CHECK(t0, XLEN_PICK(572662305, 572662305), 2)
    and     t0, a1, a2
    CHECK(t0, XLEN_PICK(269489232, 269489232), 3)
    or      t0, a1, a2
    CHECK(t0, XLEN_PICK(-231311745, -231311745), 4)
    xor     t0, a1, a2
    CHECK(t0, XLEN_PICK(-500800977, -500800977), 5)
    sll     t0, a1, a3
    CHECK(t0, XLEN_PICK(1183502080, 9773436672), 6)
    srl     t0, a2, a3
    CHECK(t0, XLEN_PICK(125866402, 576460752295072162), 7)
    sra     t0, a2, a3
    CHECK(t0, XLEN_PICK(-8351326, -8351326), 8)
    sll     t0, a1, a4
    CHECK(t0, XLEN_PICK(591751040, 2541551364173987840), 9)
    srl     t0, a2, a4
    CHECK(t0, XLEN_PICK(251732805, 268435455), 10)
    sra     t0, a2, a4
    CHECK(t0, XLEN_PICK(-16702651, -1), 11)
    slt     t0, a2, a1
    CHECK(t0, XLEN_PICK(1, 1), 12)
    slt     t0, a1, a2
    CHECK(t0, XLEN_PICK(0, 0), 13)
    sltu    t0, a2, a1
    CHECK(t0, XLEN_PICK(0, 0), 14)
    sltu    t0, a1, a2
    CHECK(t0, XLEN_PICK(1, 1), 15)
    sltu    t0, x0, a1
    CHECK(t0, XLEN_PICK(1, 1), 16)
    addi    t0, a1, -1
    CHECK(t0, XLEN_PICK(305419895, 305419895), 17)
    addi    t0, a2, 2047
    CHECK(t0, XLEN_PICK(-267240362, -267240362), 18)
    slti    t0, a2, -1
    CHECK(t0, XLEN_PICK(1, 1), 19)
    slti    t0, a1, 2047
    CHECK(t0, XLEN_PICK(0, 0), 20)
    sltiu   t0, a1, -1
    CHECK(t0, XLEN_PICK(1, 1), 21)
    sltiu   t0, a2, 5
    CHECK(t0, XLEN_PICK(0, 0), 22)
    xori    t0, a1, -1
    CHECK(t0, XLEN_PICK(-305419897, -305419897), 23)
    xori    t0, a2, 0x555
    CHECK(t0, XLEN_PICK(-267243262, -267243262), 24)
    ori     t0, a1, 0x0f0
    CHECK(t0, XLEN_PICK(305420024, 305420024), 25)
    ori     t0, a2, -2048
    CHECK(t0, XLEN_PICK(-937, -937), 26)
    andi    t0, a2, 0x7ff
    CHECK(t0, XLEN_PICK(1111, 1111), 27)
    andi    t0, a2, -16
    CHECK(t0, XLEN_PICK(-267242416, -267242416), 28)
    slli    t0, a1, 31
    CHECK(t0, XLEN_PICK(0, 655884232433860608), 29)
    srli    t0, a2, 31
    CHECK(t0, XLEN_PICK(1, 8589934591), 30)
    srai    t0, a2, 31
    CHECK(t0, XLEN_PICK(-1, -1), 31)
    srli    t0, a1, 1
    CHECK(t0, XLEN_PICK(152709948, 152709948), 32)
    srai    t0, a1, 4
    CHECK(t0, XLEN_PICK(19088743, 19088743), 33)
    lui     t0, 0x80000
    CHECK(t0, XLEN_PICK(-2147483648, -2147483648), 34)
    lui     t0, 0x7ffff
    CHECK(t0, XLEN_PICK(2147479552, 2147479552), 35)

    /* AUIPC against the address of its own label */
auipc_here:
    auipc   t0, 0
    la      t1, auipc_here
    CHECK_SAME(t0, t1, 36)
auipc_far:
    auipc   t0, 1
    la      t1, auipc_far
    sub     t0, t0, t1
    CHECK(t0, 4096, 37)

    /* FENCE executes as a no-op between a store and a load of the same word */
    la      s0, scratch
    sw      a1, 0(s0)
    fence
    fence   rw, rw
    lw      t0, 0(s0)
    CHECK_SAME(t0, a1, 38)

#if __riscv_xlen == 64
    addw    t0, a1, a2
    CHECK(t0, 38177487, 39)
    subw    t0, a2, a1
    CHECK(t0, -572662305, 40)
    sllw    t0, a1, a3
    CHECK(t0, 1183502080, 41)
    sllw    t0, a1, a4
    CHECK(t0, 591751040, 42)
    srlw    t0, a2, a3
    CHECK(t0, 125866402, 43)
    sraw    t0, a2, a3
    CHECK(t0, -8351326, 44)
    addiw   t0, a1, -1
    CHECK(t0, 305419895, 45)
    addiw   t0, a2, 0x7ff
    CHECK(t0, -267240362, 46)
    slliw   t0, a1, 4
    CHECK(t0, 591751040, 47)
    srliw   t0, a2, 4
    CHECK(t0, 251732805, 48)
    sraiw   t0, a2, 4
    CHECK(t0, -16702651, 49)
    slli    t0, a1, 40
    CHECK(t0, 3771333679364702208, 50)
    srli    t0, a2, 40
    CHECK(t0, 16777215, 51)
    srai    t0, a2, 63
    CHECK(t0, -1, 52)
    srai    t0, a1, 36
    CHECK(t0, 0, 53)
    addw    t0, a1, a1
    CHECK(t0, 610839792, 54)
#endif

    CASE_FINISH

    .data
    .balign 8
scratch:
    .space  8
