# A CSR write in the middle of ALU work

  # The CSR instructions live in Zicsr, which -march=rv32im leaves out
  .option arch, +zicsr

  .text
  .globl main
main:
  li t0, 0
  li a1, 400
system_before:
  addi t0, t0, 3
  addi a1, a1, -1
  bnez a1, system_before

  csrw mscratch, t0

  li a1, 400
system_after:
  addi t0, t0, 5
  addi a1, a1, -1
  bnez a1, system_after

  mv a0, t0
  ret
