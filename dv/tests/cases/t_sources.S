# Loads whose bytes come from the open epoch, a validated entry and memory

  # The CSR instructions live in Zicsr, which -march=rv32im leaves out
  .option arch, +zicsr

  .data
  .align 4
source_buffer:
  .set value, 0xa0b0c0d0
  .rept 256
  .word value
  .set value, value + 0x00010203
  .endr

  .text
  .globl main
main:
  la a0, source_buffer
  li a1, 16
  li s0, 0
  li t0, 0x11
  li t1, 0x22
  li t2, 0x33333333
source_loop:
  # Lane 0 is validated by the VP that the CSR read triggers; the NOPs leave it time
  sb t0, 0(a0)
  csrr t6, mscratch
  .rept 12
  nop
  .endr

  # Lane 1 stays open, lanes 2 and 3 come from memory
  sb t1, 1(a0)
  lw t3, 0(a0)
  add s0, s0, t3
  lhu t5, 0(a0)
  add s0, s0, t5

  # Same with one entry between, so in lockstep both entries share a bank
  sb t0, 4(a0)
  sw t2, 8(a0)
  csrr t6, mscratch
  .rept 12
  nop
  .endr
  sb t1, 5(a0)
  lw t4, 4(a0)
  add s0, s0, t4
  lhu t5, 4(a0)
  add s0, s0, t5

  # Lanes of one word from two validated entries and the open epoch
  sb t0, 12(a0)
  csrr t6, mscratch
  .rept 12
  nop
  .endr
  sb t1, 13(a0)
  csrr t6, mscratch
  .rept 12
  nop
  .endr
  sb t0, 14(a0)
  lw t5, 12(a0)
  add s0, s0, t5

  # A word no store has touched, from memory alone
  lw t5, 512(a0)
  add s0, s0, t5

  addi t0, t0, 1
  addi t1, t1, 3
  addi a0, a0, 16
  addi a1, a1, -1
  bnez a1, source_loop

  mv a0, s0
  ret
