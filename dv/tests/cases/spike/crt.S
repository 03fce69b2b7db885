# Spike program start-up

  .section .text.init, "ax"
  .globl _start
_start:
  # Point traps and the stack at the program
  la t0, trap_entry
  csrw mtvec, t0
  la sp, stack_top

  # Run the test and report its status to the host
  call main
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  # Report any trap as a failure with the cause above 0x100
  .align 2
trap_entry:
  csrr a0, mcause
  addi a0, a0, 0x100
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
2:
  j 2b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
