# Straight-line code longer than the micro-op cache

  .equ ROUNDS, 3
  .equ GROUPS, 1200

  .option norelax
  .text
  .globl main
main:
  li t0, ROUNDS
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0

  # Mixed compressed and full-length encodings, no branches
round:
  .rept GROUPS
  .option norvc
  addi a1, a1, 1
  .option rvc
  c.addi a2, 2
  .option norvc
  xor a3, a3, a1
  .option rvc
  c.add a4, a2
  c.mv a5, a3
  .endr
  .option norvc
  addi t0, t0, -1
  bnez t0, round

  # Check the counters
  li t1, ROUNDS * GROUPS
  sub a0, a1, t1
  li t1, 2 * ROUNDS * GROUPS
  sub t2, a2, t1
  or a0, a0, t2
  ret
