/* Constrained LR/SC loops of both widths and every ordering */

#include "common.h"

#ifndef ROUNDS
#define ROUNDS 60
#endif

volatile u64 checksum;

/* Counters on three lines, and a line of plain traffic */
static u64 counters[24] __attribute__((aligned(64)));
static u64 plain[8] __attribute__((aligned(64)));

/* Add to a word and return the old value, retrying until the SC succeeds */
#define DEFINE_FETCH_ADD(name, lr, sc, type)                                      \
  static inline type name(volatile void *address, type value)                    \
  {                                                                              \
    type old;                                                                    \
    u64 fail;                                                                    \
    __asm__ volatile("1: " lr " %0, (%2)\n"                                      \
                     "   add %1, %0, %3\n"                                       \
                     "   " sc " %1, %1, (%2)\n"                                  \
                     "   bnez %1, 1b"                                            \
                     : "=&r"(old), "=&r"(fail)                                   \
                     : "r"(address), "r"(value)                                  \
                     : "memory");                                                \
    return old;                                                                  \
  }

DEFINE_FETCH_ADD(fetch_add_w, "lr.w", "sc.w", s64)
DEFINE_FETCH_ADD(fetch_add_w_aq, "lr.w.aq", "sc.w", s64)
DEFINE_FETCH_ADD(fetch_add_w_rl, "lr.w", "sc.w.rl", s64)
DEFINE_FETCH_ADD(fetch_add_d, "lr.d", "sc.d", u64)
DEFINE_FETCH_ADD(fetch_add_d_aqrl, "lr.d.aqrl", "sc.d.aqrl", u64)
DEFINE_FETCH_ADD(fetch_add_d_rl, "lr.d.rl", "sc.d.aq", u64)

/* Store a new value only if the old one matches, retrying on a failed SC */
static inline u64 compare_swap_d(volatile void *address, u64 expected, u64 desired)
{
  u64 old;
  u64 fail;
  __asm__ volatile("1: lr.d.aq %0, (%2)\n"
                   "   bne %0, %3, 2f\n"
                   "   sc.d.rl %1, %4, (%2)\n"
                   "   bnez %1, 1b\n"
                   "2:"
                   : "=&r"(old), "=&r"(fail)
                   : "r"(address), "r"(expected), "r"(desired)
                   : "memory");
  return old;
}

/* An SC with no reservation */
static inline u64 lone_sc_w(volatile void *address, u64 value)
{
  u64 fail;
  __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(fail) : "r"(address), "r"(value) : "memory");
  return fail;
}

/* LR of one line and SC of another, which fails */
static inline u64 cross_sc_d(volatile void *reserved, volatile void *address, u64 value)
{
  u64 old;
  u64 fail;
  __asm__ volatile("lr.d %0, (%2)\n"
                   "sc.d %1, %3, (%4)"
                   : "=&r"(old), "=&r"(fail)
                   : "r"(reserved), "r"(value), "r"(address)
                   : "memory");
  return old + fail;
}

int main(void)
{
  volatile u8 *base = (volatile u8 *)counters;
  volatile u8 *side = (volatile u8 *)plain;
  u64 state = 0x15c;
  u64 total = 0;
  u32 round;

  for (round = 0; round < 24; round++) counters[round] = lcg_next(round + 7);

  for (round = 0; round < ROUNDS; round++) {
    u32 d;
    u32 w;
    u32 p;

    state = lcg_next(state);
    d = ((u32)(state >> 10) % 24) * 8;
    w = ((u32)(state >> 20) % 48) * 4;
    p = ((u32)(state >> 30) & 7) * 8;

    /* Stores waiting in the store buffer ahead of the loops */
    sd(side + p, total);
    sw(base + (w ^ 4), (u32)state);

    total += fetch_add_w(base + w, 1);

    /* The loop's SC has cleared the reservation, so this one must fail */
    if ((round & 3) == 0) total += lone_sc_w(base + w, total);

    total += fetch_add_d(base + d, state >> 40);
    total += ld(base + d);
    total += fetch_add_w_aq(base + (w ^ 64), 3);
    total += lw(base + (w ^ 64));
    total += fetch_add_d_aqrl(base + (d ^ 8), total);
    sd(side + (p ^ 8), state);
    total += fetch_add_w_rl(base + w, 5);
    total += fetch_add_d_rl(base + (d ^ 128), 7);
    total += compare_swap_d(base + d, ld(base + d), total);
    total += compare_swap_d(base + (d ^ 8), state, total);
    total += ld(side + p);

    if ((round & 3) == 2) total += cross_sc_d(base + d, side + p, total);
  }

  checksum = total;
  return 0;
}
