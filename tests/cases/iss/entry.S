/* User-mode entry for running a test program on an ISS (QEMU linux-user), linked after the
   program's own source by link.ld beside this file. It sets the register state the core
   model starts with (user mode hands over a stack pointer) and names the exit system call
   in a7, so that the program's closing ECALL ends the process with a0 as its status. */
    .section .iss_entry, "ax"
    .globl  _iss_start
_iss_start:
    li      a7, 93          /* Linux exit on RISC-V; the programs use x1..x15 only */
    li      sp, 0
    j       _start
