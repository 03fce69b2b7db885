# Every load and store width, aligned, misaligned and page crossing

  .text
  .globl main
main:
  la a0, buffer
  li a1, 0

  # Fill two pages with a byte ramp
  li t0, 0x0706050403020100
  li t1, 0x0808080808080808
  mv t2, a0
  li t3, 1024
1:
  sd t0, 0(t2)
  add t0, t0, t1
  addi t2, t2, 8
  addi t3, t3, -1
  bnez t3, 1b

  # Load every width and sign at aligned offsets
  addi s1, a0, 0x7f0
  .irp offset, 0, 8, 16, 24, 32, 56, 64, 120
  lb t0, \offset(s1)
  add a1, a1, t0
  lbu t0, \offset(s1)
  add a1, a1, t0
  lh t0, \offset(s1)
  add a1, a1, t0
  lhu t0, \offset(s1)
  add a1, a1, t0
  lw t0, \offset(s1)
  add a1, a1, t0
  lwu t0, \offset(s1)
  add a1, a1, t0
  ld t0, \offset(s1)
  add a1, a1, t0
  .endr

  # Load every width at each offset across a page boundary
  li t4, 4080
  add s1, a0, t4
  .irp offset, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
  lb t0, \offset(s1)
  add a1, a1, t0
  lbu t0, \offset(s1)
  add a1, a1, t0
  lh t0, \offset(s1)
  add a1, a1, t0
  lhu t0, \offset(s1)
  add a1, a1, t0
  lw t0, \offset(s1)
  add a1, a1, t0
  lwu t0, \offset(s1)
  add a1, a1, t0
  ld t0, \offset(s1)
  add a1, a1, t0
  .endr

  # Store every width across a line boundary inside the page, then read back
  addi s2, a0, 0x1c0
  li t5, 0x8091a2b3c4d5e6f7
  .irp offset, 49, 53, 55, 57, 59, 61, 62, 63
  sd t5, \offset(s2)
  lw t0, \offset+4(s2)
  add a1, a1, t0
  sw a1, \offset+2(s2)
  lh t0, \offset+5(s2)
  add a1, a1, t0
  sh t5, \offset+1(s2)
  lbu t0, \offset+2(s2)
  add a1, a1, t0
  sb a1, \offset+3(s2)
  ld t0, \offset(s2)
  add a1, a1, t0
  lwu t0, \offset+1(s2)
  xor t5, t5, t0
  addi s2, s2, 64
  .endr

  # Store every width across the page boundary, then read back
  li t4, 4088
  add s1, a0, t4
  .irp offset, 1, 3, 5, 7
  sd t5, \offset(s1)
  sw a1, \offset+2(s1)
  sh t5, \offset+5(s1)
  sb a1, \offset+6(s1)
  ld t0, \offset(s1)
  add a1, a1, t0
  lh t0, \offset+6(s1)
  add a1, a1, t0
  lw t0, \offset+4(s1)
  add a1, a1, t0
  lb t0, \offset+7(s1)
  add a1, a1, t0
  slli t5, t5, 3
  xor t5, t5, a1
  .endr

  # Compressed forms and loads into x0
  addi s0, a0, 256
  c.sd a1, 8(s0)
  c.sw a1, 20(s0)
  c.ld a2, 8(s0)
  c.lw a3, 20(s0)
  add a1, a1, a2
  add a1, a1, a3
  addi sp, sp, -32
  c.sdsp a1, 0(sp)
  c.swsp a1, 12(sp)
  c.ldsp a4, 0(sp)
  c.lwsp a5, 12(sp)
  addi sp, sp, 32
  add a1, a1, a4
  add a1, a1, a5
  lb x0, 3(s0)
  ld x0, 13(s0)

  # Order the stores against the loads that follow
  sd a1, 0(s0)
  fence w, r
  ld t0, 0(s0)
  fence rw, rw
  sub a1, a1, t0

  la t0, checksum
  sd a1, 0(t0)
  li a0, 0
  ret

  .bss
  .align 12
buffer:
  .space 8192

  .align 3
  .globl checksum
checksum:
  .space 8
