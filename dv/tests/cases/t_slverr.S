# Stores into the page 512 KiB above the program, which the memory answers with SLVERR

  .data
  .align 4
slverr_after:
  .word 0

  .text
  .globl main
main:
  la t0, main
  li t1, 0x80000
  add t0, t0, t1
  srli t0, t0, 12
  slli t0, t0, 12
  li t1, 0x1234
  li a1, 10
slverr_loop:
  sw t1, 0(t0)
  addi t1, t1, 1
  addi t0, t0, 4
  addi a1, a1, -1
  bnez a1, slverr_loop

  # Ordinary stores after the failing ones still reach memory
  la a0, slverr_after
  sw t1, 0(a0)
  lw a0, 0(a0)
  ret
