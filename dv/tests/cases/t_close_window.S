# Pairs and triples of stores to fresh words, each followed by a load of one of them

  # A VP forced behind the stores can close them while the last one is still being written, and
  # the load then reads an earlier entry of the group in the close window. The gap between the
  # last store and the load varies, so that the read meets the window at different points.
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

  # The load reads the first word of three, whose entry has landed by the time it is looked up
  .macro close_triple gap, offset
  sw t2, \offset(a0)
  sw t0, \offset + 4(a0)
  sw t2, \offset + 8(a0)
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
  .space 4800

  .text
  .globl main
main:
  la a0, close_buffer
  li a1, 40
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
  close_triple 0, 48
  close_triple 1, 60
  close_triple 2, 72
  close_triple 3, 84
  close_triple 4, 96
  close_triple 5, 108
  addi a0, a0, 120
  addi a1, a1, -1
  bnez a1, close_round

  mv a0, s0
  ret
