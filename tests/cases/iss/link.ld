/* The layout of tests/cases/link.ld, every address unchanged, plus the user-mode entry stub
   of entry.S beside this file in a segment of its own after the program (within reach of a
   JAL). */
OUTPUT_ARCH(riscv)
ENTRY(_iss_start)

PHDRS
{
    text PT_LOAD;
    data PT_LOAD;
    entry PT_LOAD;
}

SECTIONS
{
    . = 0x80000000;
    .text : { *(.text.init) *(.text .text.*) } :text
    .rodata : ALIGN(16) { *(.rodata .rodata.*) *(.srodata .srodata.*) } :text
    . = ALIGN(0x1000);
    .data : { *(.data .data.*) *(.sdata .sdata.*) } :data
    .tohost : ALIGN(64) { *(.tohost) } :data
    .bss : ALIGN(16) { *(.sbss .sbss.*) *(.bss .bss.*) *(COMMON) } :data
    .stack (NOLOAD) : ALIGN(16) { . += 0x1000; __stack_top = .; } :data
    _end = .;
    . = ALIGN(0x1000);
    .iss_entry : { KEEP(*(.iss_entry)) } :entry
}
