/* Bare-metal layout for the test programs: code, then data and a small stack, at the
   address an ISS such as Spike expects of its memory. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
    text PT_LOAD;
    data PT_LOAD;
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
}
