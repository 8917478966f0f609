# Test program start-up

  # The CSR instructions live in Zicsr, which -march=rv32im leaves out
  .option arch, +zicsr

  .section .text.start, "ax"
  .globl _start
_start:
  # Clear every register, since the QEMU boot ROM leaves a0, a1 and t0 set
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  # Set up gp, sp and the trap vector
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, _stack_top
  la t0, trap_entry
  csrw mtvec, t0

  # Clear bss
  la t0, _bss_start
  la t1, _bss_end
  j 2f
1:
  sw zero, 0(t0)
  addi t0, t0, 4
2:
  bltu t0, t1, 1b

  call main
  j halt

  # An unexpected trap records its cause and stops
trap_entry:
  csrr t0, mcause
  la t1, trap_cause
  sw t0, 0(t1)
  j halt

  .globl halt
halt:
  j halt

  .section .sbss, "aw", @nobits
  .align 2
  .globl trap_cause
trap_cause:
  .space 4
