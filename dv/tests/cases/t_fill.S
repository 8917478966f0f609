# More stores to distinct words than the journal holds, then read them back

  .section .noinit, "aw", @nobits
  .align 4
fill_buffer:
  .space 4096

  .text
  .globl main
main:
  la a0, fill_buffer
  li a1, 600
  li t0, 7
fill_store:
  sw t0, 0(a0)
  addi t0, t0, 13
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, fill_store

  la a0, fill_buffer
  li a1, 600
  li s0, 0
fill_load:
  lw t1, 0(a0)
  add s0, s0, t1
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, fill_load

  mv a0, s0
  ret
