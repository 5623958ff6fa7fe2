# Loop kernels with bodies of whole 32-byte blocks

  .equ WIDE_TRIPS, 1500
  .equ MIXED_TRIPS, 1500

  .option norelax
  .text
  .globl main
main:
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li a7, 0

  # Run 16 full-length instructions per trip, two blocks of eight
  li t0, WIDE_TRIPS
wide:
  .option norvc
  .rept 7
  addi a1, a1, 1
  xor a3, a3, a1
  .endr
  addi t0, t0, -1
  bnez t0, wide

  # Run 20 mixed instructions in 56 bytes per trip, blocks of 12 and 8
  li t0, MIXED_TRIPS
mixed:
  .rept 3
  .option norvc
  addi a6, a6, 3
  .option rvc
  c.add a7, a6
  c.mv a4, a7
  .option norvc
  xor a4, a4, a3
  .option rvc
  c.addi a5, 1
  c.slli a4, 1
  .endr
  .option norvc
  addi t0, t0, -1
  bnez t0, mixed

  # Check the closed forms
  li t1, WIDE_TRIPS * 7
  sub a0, a1, t1
  li t1, MIXED_TRIPS * 9
  sub t2, a6, t1
  or a0, a0, t2
  li t1, MIXED_TRIPS * 3
  sub t2, a5, t1
  or a0, a0, t2
  ret
