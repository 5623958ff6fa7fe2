# 32-bit instructions across blocks, lines and pages

  .equ ROUNDS, 24
  # Per round 3 + 11 + 13, and 7 or 12 from the page-split branch
  .equ EXPECTED, ROUNDS * 27 + (ROUNDS / 2) * 7 + (ROUNDS / 2) * 12

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s1, 0

round:
  call split_block
  call split_line
  call split_page
  call split_branch
  addi s0, s0, -1
  bnez s0, round

  # Return zero when the sum matches
  li t0, EXPECTED
  sub a0, s1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # Last parcel of the instruction in the next fetch block
  .balign 32
split_block:
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
  addi s1, s1, 3
  ret

  # Across a 64-byte line, entered at a block start
  .balign 64
  .skip 48
split_line:
  .option rvc
  .rept 7
  c.nop
  .endr
  .option norvc
  addi s1, s1, 11
  ret

  # Across a 4 KiB page
  .balign 4096
  .skip 4080
split_page:
  .option rvc
  .rept 7
  c.nop
  .endr
  .option norvc
  addi s1, s1, 13
  ret

  # A branch that changes direction every round, across a page
  .balign 4096
  .skip 4088
split_branch:
  .option norvc
  andi t0, s0, 1
  .option rvc
  c.nop
  .option norvc
  beq t0, zero, 1f
  addi s1, s1, 5
1:
  addi s1, s1, 7
  ret
