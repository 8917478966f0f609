# Loads looked up while a VP validates the entries they read

  # The CSR instructions live in Zicsr, which -march=rv32im leaves out
  .option arch, +zicsr

  .data
  .align 4
probe_buffer:
  .set value, 0xa0b0c0d0
  .rept 24
  .word value
  .set value, value + 0x01030507
  .endr

  .text
  .globl main
main:
  la a0, probe_buffer
  li s0, 0
  li t0, 0x5a
  li t1, 0xc3
  li t2, 0x11223344
  li t5, 0x01010101

  # Each probe validates a whole word through the VP of the CSR read, stores lane 0 of it again
  # into the open epoch, and loads the word. Run at interval 16, the interval VP falls around the
  # load. The NOPs after the CSR read move the VP, and the NOPs or the second, coalescing store
  # before the load move the load, so that the VP meets the load at different stages.
  .irp gap, 0, 1, 2, 3, 4
  .irp pad, 12, 13, 14, 15
  sw t2, 0(a0)
  csrr t6, mscratch
  .rept \pad
  nop
  .endr
  sb t0, 0(a0)
  .if \gap == 4
  sb t1, 0(a0)
  .else
  .rept \gap
  nop
  .endr
  .endif
  lw t3, 0(a0)
  slli s0, s0, 1
  xor s0, s0, t3
  addi a0, a0, 4
  addi t0, t0, 1
  add t2, t2, t5
  .endr
  .endr

  mv a0, s0
  ret
