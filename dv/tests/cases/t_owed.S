# Store pairs behind a run of register-only instructions, then every word read back

  # Every word is written once with a value that depends only on the step, so two cores that
  # run this program on one memory in split mode leave the same memory as one core does. The
  # store phase has no load, and the buffer is not cleared at start-up, so both cores of split
  # mode run it at one instruction per cycle in the same cycles, and a drain request written a
  # known number of cycles ahead of a pair meets both cores at a chosen point.
  .section .noinit, "aw", @nobits
  .align 4
owed_buffer:
  .space 12800

  .text
  .globl main
main:
  la a0, owed_buffer
  li a1, 1600
  li t0, 3
owed_step:
  addi t0, t0, 5
  xor t1, t0, a1
  addi t2, t1, 9
  slli t3, t0, 2
  add t1, t1, t3
  addi t2, t2, 1
  xor t3, t3, t2
  addi t1, t1, 3
  addi t2, t2, 7
  add t1, t1, t3
  addi t1, t1, 1
  addi t2, t2, 2
  .globl owed_pair
owed_pair:
  sw t1, 0(a0)
  sw t2, 4(a0)
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, owed_step

  la a0, owed_buffer
  li a1, 3200
  li s0, 0
owed_sum:
  lw t4, 0(a0)
  add s0, s0, t4
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, owed_sum

  mv a0, s0
  ret
