/* Fill and copy loops */

#include "common.h"

volatile u64 checksum;

static u8 source[1536] __attribute__((aligned(64)));
static u8 target[1600] __attribute__((aligned(64)));

/* Fill with bytes, halfwords and words in turn */
static void __attribute__((noinline)) fill(u8 *buffer, u32 length, u64 seed)
{
  u32 i = 0;

  while (i + 8 <= length) {
    buffer[i] = (u8)seed;
    *(volatile u16 *)(buffer + i + 1) = (u16)(seed >> 8);
    *(volatile u32 *)(buffer + i + 3) = (u32)(seed >> 24);
    buffer[i + 7] = (u8)(seed >> 56);
    seed = lcg_next(seed);
    i += 8;
  }
  while (i < length) {
    buffer[i] = (u8)i;
    i++;
  }
}

/* Copy doublewords at any alignment, then the tail byte by byte */
static void __attribute__((noinline)) copy(u8 *to, const u8 *from, u32 length)
{
  u32 i = 0;

  while (i + 8 <= length) {
    *(volatile u64 *)(to + i) = *(volatile const u64 *)(from + i);
    i += 8;
  }
  while (i < length) {
    to[i] = from[i];
    i++;
  }
}

/* Sum the copy with signed loads of every width */
static u64 __attribute__((noinline)) sum(const u8 *buffer, u32 length)
{
  u64 total = 0;
  u32 i;

  for (i = 0; i + 8 <= length; i += 8) {
    total += *(volatile const s8 *)(buffer + i);
    total += *(volatile const s16 *)(buffer + i + 1);
    total += *(volatile const s32 *)(buffer + i + 3);
    total ^= *(volatile const u64 *)(buffer + i + 5);
  }
  return total;
}

int main(void)
{
  u64 total = 0;
  u32 round;

  fill(source, sizeof(source), 0x5eed);

  /* Copy with every relative alignment of source and target */
  for (round = 0; round < 8; round++) {
    copy(target + round, source + 7 - round, 1024 + 8 * round + round);
    total += sum(target + round, 1024);
    fill(source + 64 * round, 100 + round, total);
  }

  /* Copy overlapping ranges forward so that loads read the stores just made */
  copy(source + 8, source, 512);
  copy(source + 3, source, 256);
  total += sum(source, 768);

  checksum = total;
  return 0;
}
