# Stores to a scratch page outside the golden region between loads and stores of a buffer

  .bss
  .align 4
count_buffer:
  .space 256

  .text
  .globl main
main:
  # The scratch page lies 512 KiB above the program, so a test can make its writes fail
  la t0, main
  li t1, 0x80000
  add t0, t0, t1
  srli t0, t0, 12
  slli t0, t0, 12
  la t2, count_buffer
  li a1, 2000
  li s0, 0
  li s1, 1
count_loop:
  andi t3, a1, 63
  slli t3, t3, 2
  add t4, t0, t3
  sw a1, 0(t4)
  add t4, t2, t3
  lw t5, 0(t4)
  add t5, t5, a1
  sw t5, 0(t4)
  mul s1, s1, a1
  addi s1, s1, 7
  xor s0, s0, s1
  add s0, s0, t5
  srli t6, s0, 3
  xor s0, s0, t6
  addi a1, a1, -1
  bnez a1, count_loop

  mv a0, s0
  ret
