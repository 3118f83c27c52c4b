# Start-up code for the trace kernels

  .section .text.start, "ax"
  .globl _start
_start:
  # Every register is written before main, so the trace defines its whole state
  .irp reg, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li x\reg, 0
  .endr

  li t0, 0x2000
  csrs mstatus, t0
  csrwi fcsr, 0
  .irp reg, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fmv.d.x f\reg, zero
  .endr

  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top

  # Clear bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  li t0, 0
  li t1, 0

  call main

  # Exit code in tohost: (code << 1) | 1
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
3:
  j 3b

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
