# Stores that keep the drain busy around one CSR write

  # The CSR instructions live in Zicsr, which -march=rv32im leaves out
  .option arch, +zicsr

  .bss
  .align 4
sysdrain_buffer:
  .space 2048

  .text
  .globl main
  .globl sysdrain_point
main:
  la a0, sysdrain_buffer
  li a1, 300
  li t0, 5
sysdrain_before:
  sw t0, 0(a0)
  addi t0, t0, 7
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, sysdrain_before

  # Plain ALU records right ahead of the CSR write, one per cycle
  addi t1, t0, 1
  addi t1, t1, 1
  addi t1, t1, 1
  addi t1, t1, 1
  addi t1, t1, 1
sysdrain_point:
  csrw mscratch, t1

  la a0, sysdrain_buffer
  li a1, 200
sysdrain_after:
  sw t1, 0(a0)
  addi t1, t1, 3
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, sysdrain_after

  mv a0, t1
  ret
