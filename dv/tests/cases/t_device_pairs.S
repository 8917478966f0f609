# Memory and device stores in one epoch, then two device loads back to back; golden: none

  .text
  .globl main
main:
  li a0, 0x40000000
  li a2, 0x80080000
  li a1, 10
  li s0, 0
  li t2, 1
  li t3, 2
pair_loop:
  # Flag word, doorbell, flag word again, second doorbell to the same register
  sw t2, 0(a2)
  sw a1, 0(a0)
  sw t3, 0(a2)
  sw a1, 0(a0)

  # Two SEQUENCE reads with nothing between them
  lw t0, 8(a0)
  lw t1, 8(a0)
  add s0, s0, t0
  add s0, s0, t1
  addi a1, a1, -1
  bnez a1, pair_loop

  mv a0, s0
  ret
