# Start-up and exit

  .equ TEST_DEVICE, 0x100000
  .equ EXIT_PASS, 0x5555
  .equ EXIT_FAIL, 0x3333

  .section .text.init, "ax"
  .globl _start
_start:
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top

  # Take any trap as a failure
  la t0, trap
  csrw mtvec, t0

  # Enable the FPU
  li t0, 0x2000
  csrs mstatus, t0

  # Clear bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main

  # Report the status of main to the test device
exit:
  li t0, TEST_DEVICE
  li t1, EXIT_PASS
  beqz a0, finish
  slli a0, a0, 16
  li t1, EXIT_FAIL
  or t1, t1, a0

  # The committed path ends with this store, because the ISA simulator can
  # stop the hart at any point after it.
  .globl finish
finish:
  sw t1, 0(t0)
halt:
  j halt

  .balign 4
trap:
  li a0, 0xff
  j exit
