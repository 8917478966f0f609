# Stores to consecutive words, each followed by a load of its word after 0 to 4 other
# instructions

  .section .noinit, "aw", @nobits
  .align 4
  .globl open_load_buffer
open_load_buffer:
  .space 2048

  .text
  .globl main
main:
  la a0, open_load_buffer
  li a1, 100
  li t0, 9
  li s0, 0
open_load_step:
  # Load right behind the store
  sw t0, 0(a0)
  lw t1, 0(a0)
  add s0, s0, t1

  # One to four instructions between store and load
  sw t0, 4(a0)
  addi t0, t0, 3
  lw t1, 4(a0)
  add s0, s0, t1
  sw t0, 8(a0)
  addi t0, t0, 3
  xor s0, s0, t0
  lw t1, 8(a0)
  add s0, s0, t1
  sw t0, 12(a0)
  addi t0, t0, 3
  xor s0, s0, t0
  add s0, s0, a1
  lw t1, 12(a0)
  add s0, s0, t1
  sw t0, 16(a0)
  addi t0, t0, 3
  xor s0, s0, t0
  add s0, s0, a1
  xor s0, s0, a0
  lw t1, 16(a0)
  add s0, s0, t1

  addi t0, t0, 3
  addi a0, a0, 20
  addi a1, a1, -1
  bnez a1, open_load_step

  mv a0, s0
  ret
