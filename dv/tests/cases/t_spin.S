# A long loop with no data access

  .text
  .globl main
main:
  li t0, 40000
spin_loop:
  addi t0, t0, -1
  bnez t0, spin_loop
  li a0, 0
  ret
