# Device writes and reads between memory stores, each of which must happen once; golden: none

  .bss
  .align 4
steps_buffer:
  .space 256

  .text
  .globl main
main:
  li a0, 0x40000000
  la a2, steps_buffer
  li a1, 12
  li s0, 0
  li s1, 0
steps_loop:
  # Memory store, FIFO push, memory store, SEQUENCE read
  sw a1, 0(a2)
  sw a1, 0(a0)
  addi t1, a1, 100
  sw t1, 4(a2)
  lw t0, 8(a0)
  add s0, s0, t0
  sw s0, 8(a2)
  li t2, 60
steps_work:
  addi s1, s1, 1
  addi t2, t2, -1
  bnez t2, steps_work
  addi a2, a2, 16
  addi a1, a1, -1
  bnez a1, steps_loop

  mv a0, s0
  ret
