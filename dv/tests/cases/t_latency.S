# Loads from each source class, for the load latency table

  # The CSR instructions live in Zicsr, which -march=rv32im leaves out
  .option arch, +zicsr

  .data
  .align 4
latency_memory:
  .set value, 0x13572468
  .rept 64
  .word value
  .set value, value + 0x01020305
  .endr
latency_buffer:
  .set value, 0xa1b2c3d4
  .rept 256
  .word value
  .set value, value + 0x00010203
  .endr

  .text
  .globl main
main:
  la a0, latency_buffer
  la a2, latency_memory
  li a1, 8
  li s0, 0
  li t0, 0x5a
  li t1, 0x3c
  li t2, 0x0f0f0f0f
latency_loop:
  # Memory only
  lw t3, 0(a2)
  add s0, s0, t3

  # Bytes of the store just accepted, still in the in-flight table
  sw t2, 0(a0)
  lw t3, 0(a0)
  add s0, s0, t3

  # One open entry, landed well before the load
  sw t2, 4(a0)
  .rept 8
  nop
  .endr
  lw t3, 4(a0)
  add s0, s0, t3

  # Two entries in adjacent slots: lane 0 validated by the VP of the CSR read, lane 1 open
  sb t0, 8(a0)
  csrr t6, mscratch
  .rept 12
  nop
  .endr
  sb t1, 9(a0)
  .rept 8
  nop
  .endr
  lhu t3, 8(a0)
  add s0, s0, t3

  # Two entries two slots apart, with another word's entry between them
  sb t0, 12(a0)
  sw t2, 16(a0)
  csrr t6, mscratch
  .rept 12
  nop
  .endr
  sb t1, 13(a0)
  .rept 8
  nop
  .endr
  lhu t3, 12(a0)
  add s0, s0, t3

  # Lane 0 from an open entry, the other lanes from memory
  sb t0, 20(a0)
  .rept 8
  nop
  .endr
  lw t3, 20(a0)
  add s0, s0, t3

  addi t0, t0, 1
  addi t1, t1, 3
  addi t2, t2, 17
  addi a0, a0, 32
  addi a2, a2, 4
  addi a1, a1, -1
  bnez a1, latency_loop

  mv a0, s0
  ret
