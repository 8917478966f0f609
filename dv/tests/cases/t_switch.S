# Write-once stores and loads of the word stored one step earlier

  # Every word is written once with a value that depends only on the step, so two cores that
  # run this program on one memory in split mode leave the same memory as one core does

  .bss
  .align 4
switch_buffer:
  .space 8192

  .text
  .globl main
main:
  la a0, switch_buffer
  addi a0, a0, 4
  li a1, 1900
  li t0, 5
  li s0, 0
switch_loop:
  lw t1, -4(a0)
  add s0, s0, t1
  mul t2, t0, a1
  xor t2, t2, s0
  sw t2, 0(a0)
  addi t0, t0, 7
  li t3, 6
switch_work:
  addi t3, t3, -1
  bnez t3, switch_work
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, switch_loop

  mv a0, s0
  ret
