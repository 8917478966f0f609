# A device load right behind a memory store in every step; golden: none

  # Not cleared at start-up, so every word is written once
  .section .noinit, "aw", @nobits
  .align 2
  .globl load_buffer
load_buffer:
  .space 96

  .text
  .globl main
main:
  li a0, 0x40000000
  la a2, load_buffer
  li a1, 12
  li s0, 0
load_step:
  # The SEQUENCE read follows the store in the next cycle
  sw a1, 0(a2)
  lw t0, 8(a0)
  add s0, s0, t0
  sw s0, 4(a2)
  addi a2, a2, 8
  addi a1, a1, -1
  bnez a1, load_step

  mv a0, s0
  ret
