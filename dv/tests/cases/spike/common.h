/* Spike program helpers */

#ifndef SPIKE_COMMON_H
#define SPIKE_COMMON_H

typedef unsigned char u8;
typedef signed char s8;
typedef unsigned short u16;
typedef short s16;
typedef unsigned int u32;
typedef int s32;
typedef unsigned long u64;
typedef long s64;

/* Step a 64-bit linear congruential generator */
static inline u64 lcg_next(u64 state)
{
  return state * 6364136223846793005ul + 1442695040888963407ul;
}

/* Load and store with exactly the named instruction */
#define DEFINE_LOAD(name, type)                                        \
  static inline type name(volatile const void *address)                \
  {                                                                    \
    type value;                                                        \
    __asm__ volatile(#name " %0, 0(%1)" : "=r"(value) : "r"(address) : "memory"); \
    return value;                                                      \
  }
#define DEFINE_STORE(name, type)                                       \
  static inline void name(volatile void *address, type value)         \
  {                                                                    \
    __asm__ volatile(#name " %0, 0(%1)" : : "r"(value), "r"(address) : "memory"); \
  }

DEFINE_LOAD(lb, s64)
DEFINE_LOAD(lbu, u64)
DEFINE_LOAD(lh, s64)
DEFINE_LOAD(lhu, u64)
DEFINE_LOAD(lw, s64)
DEFINE_LOAD(lwu, u64)
DEFINE_LOAD(ld, u64)
DEFINE_STORE(sb, u64)
DEFINE_STORE(sh, u64)
DEFINE_STORE(sw, u64)
DEFINE_STORE(sd, u64)

/* Result word read back by the testbench image */
extern volatile u64 checksum;

#endif
