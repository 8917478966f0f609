# Peripheral accesses that must happen exactly once; golden: none

  .text
  .globl main
main:
  li a0, 0x40000000
  li a1, 20
  li s0, 0
  li s1, 0
device_loop:
  # FIFO push, then a SEQUENCE read, with ordinary work between
  sw a1, 0(a0)
  lw t0, 8(a0)
  add s0, s0, t0
  li t1, 40
device_work:
  addi s1, s1, 1
  addi t1, t1, -1
  bnez t1, device_work
  addi a1, a1, -1
  bnez a1, device_loop

  mv a0, s0
  ret
