# Partial stores to one word in consecutive cycles, and loads right behind stores

  .data
  .align 4
merge_buffer:
  .set value, 0x11223344
  .rept 72
  .word value
  .set value, value + 0x01010101
  .endr

  .text
  .globl main
main:
  la a0, merge_buffer
  li a1, 64
  li s0, 0
  li t0, 0x5a
  li t1, 0xc3
merge_loop:
  # Two byte stores to one word one cycle apart, then the whole word at once
  sb t0, 0(a0)
  sb t1, 1(a0)
  lw t2, 0(a0)
  add s0, s0, t2

  # A halfword over the upper lanes, then loads of old and new bytes
  sh t1, 2(a0)
  lbu t3, 1(a0)
  add s0, s0, t3
  lw t4, 0(a0)
  xor s0, s0, t4

  # A word store and at once a load of part of it
  sw s0, 4(a0)
  lhu t5, 6(a0)
  add s0, s0, t5

  # Three byte stores back to back into the next word, then the word
  sb t0, 9(a0)
  sb t1, 10(a0)
  sb t0, 11(a0)
  lw t6, 8(a0)
  add s0, s0, t6

  addi t0, t0, 7
  addi t1, t1, 13
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, merge_loop

  mv a0, s0
  ret
