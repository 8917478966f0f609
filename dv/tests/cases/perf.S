# Commit-rate stream: one store in four instructions to sequential words

  .section .noinit, "aw", @nobits
  .align 4
stream_buffer:
  .space 65536

  .text
  .globl main
main:
  # Run 256 iterations of 64 stores each, every store to a new word
  la a0, stream_buffer
  li a1, 256
  li t0, 1
  li t1, 3
  li t2, 5
stream_loop:
  .set offset, 0
  .rept 63
  sw t0, offset(a0)
  add t0, t0, t1
  xor t1, t1, t2
  addi t2, t2, 7
  .set offset, offset + 4
  .endr

  # Last group carries the loop control
  sw t0, 252(a0)
  addi a0, a0, 256
  addi a1, a1, -1
  bnez a1, stream_loop

  mv a0, t0
  ret
