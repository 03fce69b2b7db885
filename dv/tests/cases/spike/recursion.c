/* Recursion with its frames on the stack */

#include "common.h"

volatile u64 checksum;

/* Keep a small array in every frame and read the caller's copy through a pointer */
static u64 __attribute__((noinline)) descend(u32 depth, volatile u8 *parent, u64 seed)
{
  volatile u8 frame[24];
  volatile u32 words[3];
  u64 below;
  u32 i;

  for (i = 0; i < sizeof(frame); i++) frame[i] = (u8)(parent[(i + depth) % 24] + i + seed);
  words[depth % 3] = (u32)seed;
  words[(depth + 1) % 3] = depth;
  words[(depth + 2) % 3] = (u32)(seed >> 32);
  if (depth == 0) return frame[5] + words[1];

  below = descend(depth - 1, frame, lcg_next(seed));
  for (i = 0; i < sizeof(frame); i += 3) below += frame[i] + (s8)parent[i + 1];
  return below + words[depth % 3] + (depth & 1 ? descend(depth / 4, frame, below) : 0);
}

/* Fibonacci with the call tree on the stack */
static u64 __attribute__((noinline)) fib(u32 n)
{
  volatile u64 local = n;

  if (n < 2) return local;
  return fib(n - 1) + fib(n - 2) + (local & 1);
}

int main(void)
{
  static volatile u8 root[24];
  u64 total;
  u32 i;

  for (i = 0; i < sizeof(root); i++) root[i] = (u8)(i * 29);
  total = descend(24, root, 0x600d);
  total += fib(11);
  checksum = total;
  return 0;
}
