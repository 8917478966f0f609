# Stores to distinct words, each followed by loads of the words stored just before it

  # The loads keep the journal banks busy with lookups around every store, so that a store of
  # an epoch that a VP closes is still being written at the VP now and then
  .section .noinit, "aw", @nobits
  .align 4
landing_pad:
  .space 16
  .globl landing_buffer
landing_buffer:
  .space 2048

  .text
  .globl main
main:
  la a0, landing_buffer
  li a1, 480
  li t0, 3
  li s0, 0
landing_step:
  sw t0, 0(a0)
  lw t1, -4(a0)
  lw t2, -8(a0)
  lw t3, -12(a0)
  add s0, s0, t1
  xor s0, s0, t2
  add s0, s0, t3
  addi t0, t0, 11
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, landing_step

  mv a0, s0
  ret
