/* Boot image at the QEMU virt RAM base, plus the fixed regions of the paged kernel */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  .text 0x80000000 : {
    KEEP(*(.text.init))
    *(.text .text.*)
  }

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }

  .data : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }

  .bss (NOLOAD) : {
    . = ALIGN(8);
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }

  .stack (NOLOAD) : {
    . = ALIGN(16);
    . += 0x4000;
    __stack_top = .;
  }

  ASSERT(. <= 0x80030000, "image runs into the paged-code area")

  /* Paged kernel only. Page 1 sits below page 0 in physical memory on purpose. */
  .vm_page1 0x40601000 : AT(0x80030000) { KEEP(*(.vm_page1)) }
  .vm_page0 0x40600000 : AT(0x80031000) { KEEP(*(.vm_page0)) }
  .vm_alt 0x80032000 : AT(0x80032000) { KEEP(*(.vm_alt)) }
  .vm_pt 0x80040000 : AT(0x80040000) { KEEP(*(.vm_pt)) }
  .vm_mega 0x40000000 : AT(0x80200000) { KEEP(*(.vm_mega .vm_mega.*)) }

  /DISCARD/ : { *(.comment) *(.note .note.*) *(.riscv.attributes) *(.eh_frame) }
}
