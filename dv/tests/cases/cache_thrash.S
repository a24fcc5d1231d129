// ============================================================================
// cache_thrash.S : straight-line code larger than the cache
// ============================================================================

  .equ  NUM_BLOCKS, 640
  .equ  NUM_PASSES, 2

// One 64-byte line of arithmetic, a store in every fourth line
  .macro thrash_block index
  add   a0, a0, a1
  xori  a1, a0, (\index * 37) & 0x7ff
  slli  a2, a1, 3
  srli  a3, a0, 5
  xor   a4, a2, a3
  addw  a5, a4, a0
  mul   a6, a5, a1
  sub   a0, a6, a2
  or    t3, a0, a4
  sltu  t4, t3, a5
  add   a1, a1, t4
  srai  t5, a6, 7
  bltu  t3, a5, 1f
  xor   a0, a0, t5
1:
  .if (\index % 4) == 0
  sd    a0, ((\index / 4) % 32) * 8(s0)
  .else
  addi  a2, a2, \index & 0xff
  .endif
  addi  a1, a1, (\index * 11) & 0xff
  .endm

  .text
  .globl main
  .balign 64
main:
  la    s0, thrash_buffer
  li    s1, NUM_PASSES
  li    a0, 1
  li    a1, 7

pass:
  .set  block, 0
  .rept NUM_BLOCKS
  thrash_block block
  .set  block, block + 1
  .endr

  addi  s1, s1, -1
  bnez  s1, pass

  la    t0, thrash_checksum
  sd    a0, 0(t0)
  li    a0, 0
  ret

  .bss
  .balign 64
thrash_buffer:
  .space 256

  .data
  .balign 8
thrash_checksum:
  .dword 0
