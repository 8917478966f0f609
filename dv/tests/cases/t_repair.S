# Rounds of stores to a small buffer, each read back several times

  .data
  .align 4
repair_buffer:
  .space 128

  .text
  .globl main
main:
  li s1, 24
  li s0, 0
  li t0, 0x1000
repair_round:
  la a0, repair_buffer
  li a1, 32
repair_store:
  sw t0, 0(a0)
  addi t0, t0, 0x101
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, repair_store

  # Loads of every word, while its entries wait validated in the journal
  li a2, 6
repair_pass:
  la a0, repair_buffer
  li a1, 32
repair_load:
  lw t1, 0(a0)
  add s0, s0, t1
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, repair_load
  addi a2, a2, -1
  bnez a2, repair_pass

  addi s1, s1, -1
  bnez s1, repair_round
  mv a0, s0
  ret
