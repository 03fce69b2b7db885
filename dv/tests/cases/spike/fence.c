/* Stores and loads around fences with every common predecessor and successor set */

#include "common.h"

#ifndef ROUNDS
#define ROUNDS 120
#endif

volatile u64 checksum;

static u64 data[32] __attribute__((aligned(64)));
static u64 flags[8] __attribute__((aligned(64)));

#define FENCE(sets) __asm__ volatile("fence " sets ::: "memory")

int main(void)
{
  volatile u8 *base = (volatile u8 *)data;
  volatile u8 *flag = (volatile u8 *)flags;
  u64 state = 0xfe7;
  u64 total = 0;
  u32 round;

  for (round = 0; round < 32; round++) data[round] = lcg_next(round + 3);

  for (round = 0; round < ROUNDS; round++) {
    u32 a;
    u32 b;
    u32 f;

    state = lcg_next(state);
    a = ((u32)(state >> 12) & 31) * 8;
    b = ((u32)(state >> 20) & 255) & ~3u;
    f = ((u32)(state >> 28) & 7) * 8;

    /* Message passing: data, then the flag, then read both back */
    sd(base + a, state);
    FENCE("w,w");
    sd(flag + f, round);
    FENCE("w,r");
    total += ld(flag + f);
    total += ld(base + a);

    /* Store then load of another address across each store-to-load fence */
    sw(base + b, total);
    FENCE("rw,rw");
    total += lw(base + (b ^ 64));
    sh(base + (b ^ 8), total >> 5);
    FENCE("w,rw");
    total += lhu(base + (b ^ 12));
    sb(base + (b ^ 16), total);
    __asm__ volatile("fence.tso" ::: "memory");
    total += lbu(base + (b ^ 16));
    sd(base + (a ^ 128), total);
    FENCE("iorw,iorw");
    total ^= ld(base + (a ^ 136));
    sw(flag + (f ^ 8), total);
    FENCE("ow,ir");
    total += lw(flag + (f ^ 8) + 4);

    /* Fences that order nothing beyond the memory model */
    total += ld(base + (a ^ 8));
    FENCE("r,r");
    total += lw(base + (b ^ 4));
    FENCE("r,rw");
    sd(base + (a ^ 16), total);
    FENCE("rw,w");
    sw(base + (b ^ 32), total >> 11);
    FENCE("o,i");
    total += lh(base + (b ^ 32) + 2);
    FENCE("i,o");
    total += ld(base + (a ^ 16));
  }

  checksum = total;
  return 0;
}
