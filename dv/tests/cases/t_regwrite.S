# Register writes at every position of a 23-instruction body, no data access

  .text
  .globl main
main:
  li s0, 300
  li t0, 0
regwrite_loop:
  # t0 is written three times per body, every other register once
  addi t0, t0, 1
  add a2, t0, s0
  xor a3, a2, t0
  addi t0, t0, 2
  add a4, a3, a2
  sub a5, a4, t0
  addi t0, t0, 3
  or a6, a5, a3
  and a7, a6, a4
  add s2, a7, a5
  add s3, s2, a6
  xor s4, s3, a7
  add s5, s4, s2
  sub s6, s5, s3
  add s7, s6, s4
  xor s8, s7, s5
  add s9, s8, s6
  add s10, s9, s7
  add s11, s10, s8
  add t3, s11, s9
  add t4, t3, s10
  addi s0, s0, -1
  bnez s0, regwrite_loop

  mv a0, t4
  ret
