# Pairs of stores to fresh words, each first word read back soon after the second store

  # A VP forced behind the second store of a pair can close the pair while that store is still
  # being written, and the load of the first word then reads its entry in the close window. The
  # gap between the second store and the load varies, so that the read meets the window at
  # different points.
  .macro close_pair gap, offset
  sw t0, \offset(a0)
  sw t2, \offset + 4(a0)
  .rept \gap
  nop
  .endr
  lw t1, \offset(a0)
  add s0, s0, t1
  addi t0, t0, 11
  addi t2, t2, 13
  .endm

  .section .noinit, "aw", @nobits
  .align 4
  .globl close_buffer
close_buffer:
  .space 3840

  .text
  .globl main
main:
  la a0, close_buffer
  li a1, 80
  li t0, 5
  li t2, 6
  li s0, 0
close_round:
  close_pair 0, 0
  close_pair 1, 8
  close_pair 2, 16
  close_pair 3, 24
  close_pair 4, 32
  close_pair 5, 40
  addi a0, a0, 48
  addi a1, a1, -1
  bnez a1, close_round

  mv a0, s0
  ret
