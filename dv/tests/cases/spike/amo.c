/* AMOs of every function and width against plain loads and stores */

#include "common.h"

#ifndef ROUNDS
#define ROUNDS 90
#endif

volatile u64 checksum;

/* Two lines of targets, so that neighbouring AMOs share a line or not */
static u64 words[16] __attribute__((aligned(64)));

/* AMO with exactly the named instruction, returning the old value */
#define DEFINE_AMO(name, insn, type)                                              \
  static inline type name(volatile void *address, type operand)                  \
  {                                                                              \
    type old;                                                                    \
    __asm__ volatile(insn " %0, %2, (%1)" : "=r"(old) : "r"(address), "r"(operand) \
                     : "memory");                                                \
    return old;                                                                  \
  }

DEFINE_AMO(amoswap_w, "amoswap.w", s64)
DEFINE_AMO(amoadd_w, "amoadd.w.aq", s64)
DEFINE_AMO(amoxor_w, "amoxor.w", s64)
DEFINE_AMO(amoand_w, "amoand.w.rl", s64)
DEFINE_AMO(amoor_w, "amoor.w.aqrl", s64)
DEFINE_AMO(amomin_w, "amomin.w", s64)
DEFINE_AMO(amomax_w, "amomax.w.aq", s64)
DEFINE_AMO(amominu_w, "amominu.w", s64)
DEFINE_AMO(amomaxu_w, "amomaxu.w.rl", s64)
DEFINE_AMO(amoswap_d, "amoswap.d.aqrl", u64)
DEFINE_AMO(amoadd_d, "amoadd.d", u64)
DEFINE_AMO(amoxor_d, "amoxor.d.aq", u64)
DEFINE_AMO(amoand_d, "amoand.d", u64)
DEFINE_AMO(amoor_d, "amoor.d.rl", u64)
DEFINE_AMO(amomin_d, "amomin.d.aqrl", u64)
DEFINE_AMO(amomax_d, "amomax.d", u64)
DEFINE_AMO(amominu_d, "amominu.d.aq", u64)
DEFINE_AMO(amomaxu_d, "amomaxu.d", u64)

/* AMO that writes no register */
static inline void amoadd_d_x0(volatile void *address, u64 operand)
{
  __asm__ volatile("amoadd.d x0, %1, (%0)" : : "r"(address), "r"(operand) : "memory");
}

/* Operand with its sign and magnitude drawn, so that signed and unsigned order differ */
static inline u64 operand_of(u64 state, u32 shift)
{
  u64 value = state >> shift;
  if (value & 1) value = ~value;
  if (value & 2) value &= 0xff;
  return value;
}

int main(void)
{
  volatile u8 *base = (volatile u8 *)words;
  u64 state = 0xa70;
  u64 total = 0;
  u32 round;

  /* Start from known contents */
  for (round = 0; round < 16; round++) words[round] = lcg_next(round) ^ ((u64)round << 60);

  for (round = 0; round < ROUNDS; round++) {
    u32 d;
    u32 w;
    u64 x;

    state = lcg_next(state);
    d = ((u32)(state >> 8) & 15) * 8;
    w = ((u32)(state >> 12) & 31) * 4;
    x = operand_of(state, 3);

    /* Word forms, the second of each pair on the other half of a doubleword */
    total += amoswap_w(base + w, x);
    total += amoadd_w(base + (w ^ 4), total);
    total ^= amoxor_w(base + w, x << 7);
    total += amoand_w(base + (w ^ 4), ~x);
    total += amoor_w(base + w, x >> 9);
    total += amomin_w(base + (w ^ 4), x ^ total);
    total += amomax_w(base + w, operand_of(state, 17));
    total += amominu_w(base + (w ^ 4), operand_of(state, 23));
    total += amomaxu_w(base + w, operand_of(state, 29));

    /* A store right before an AMO and a load right after it, on one address */
    sd(base + d, total);
    total += amoswap_d(base + d, x);
    total ^= ld(base + d);
    total += amoadd_d(base + d, total);
    total += lw(base + d + 4);
    total ^= amoxor_d(base + (d ^ 64), x);
    total += amoand_d(base + d, ~(x << 3));
    sw(base + (d ^ 64), total);
    total += amoor_d(base + (d ^ 64), x >> 5);
    total += amomin_d(base + d, operand_of(state, 40));
    total += amomax_d(base + (d ^ 8), operand_of(state, 46));
    total += amominu_d(base + d, x ^ total);
    total += lhu(base + (d ^ 8) + 2);
    total += amomaxu_d(base + (d ^ 8), operand_of(state, 52));
    amoadd_d_x0(base + (d ^ 64), x);
    total += lb(base + (d ^ 64) + 7);
  }

  checksum = total;
  return 0;
}
