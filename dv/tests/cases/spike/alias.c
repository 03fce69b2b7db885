/* Aliasing-heavy random loads and stores over a few granules */

#include "common.h"

#ifndef GRANULES
#define GRANULES 32
#endif
#ifndef SEED
#define SEED 1
#endif
#ifndef ROUNDS
#define ROUNDS 700
#endif

#define POOL_BYTES (GRANULES * 8)

volatile u64 checksum;

/* One spare doubleword takes the tail of an access that starts in the last granule */
static u64 pool[GRANULES + 1] __attribute__((aligned(64)));

/* Byte offset in the pool, at any alignment */
static inline u32 any_offset(u64 state, u32 shift)
{
  return (u32)(state >> shift) & (POOL_BYTES - 1);
}

/* Offset near a recent store, a few bytes either side */
static inline u32 near_offset(u32 offset, u64 state, u32 shift)
{
  return (offset + ((u32)(state >> shift) & 15) - 6) & (POOL_BYTES - 1);
}

int main(void)
{
  volatile u8 *base = (volatile u8 *)pool;
  u64 state = SEED;
  u64 total = 0;
  u32 round;
  u32 last = 0;

  /* Start from known contents */
  for (round = 0; round <= GRANULES; round++) pool[round] = lcg_next(round + SEED);

  for (round = 0; round < ROUNDS; round++) {
    u32 a;
    u32 b;
    u32 c;

    state = lcg_next(state);
    a = any_offset(state, 20) & ~7u;
    b = any_offset(state, 28);
    c = any_offset(state, 36);

    /* Stores of every width, loads right behind them at varying distances */
    sd(base + a, state ^ total);
    total += lb(base + near_offset(a, state, 44));
    sh(base + b, total >> 3);
    total += lwu(base + (near_offset(b, state, 48) & ~3u));
    sb(base + c, total);
    total ^= ld(base + near_offset(last, state, 52));
    sw(base + (c & ~3u), total >> 17);
    total += lh(base + near_offset(c, state, 56));
    total += lbu(base + any_offset(state, 8));
    sw(base + near_offset(b, state, 12), total);
    total += lw(base + any_offset(state, 4));
    total ^= ld(base + (near_offset(a, state, 60) & ~7u));
    sd(base + b, total);
    total += lhu(base + near_offset(c, state, 0));
    last = b;
  }

  checksum = total;
  return 0;
}
