/* Linked-list walk */

#include "common.h"

#define NODES 96

struct node {
  struct node *next;
  s32 value;
  s16 weight;
  u8 visits;
  s8 delta;
};

volatile u64 checksum;

static struct node nodes[NODES];
static u32 order[NODES];

/* Link the nodes in a shuffled order so that each hop lands on another line */
static struct node *__attribute__((noinline)) build(u64 seed)
{
  u32 i;

  for (i = 0; i < NODES; i++) order[i] = i;
  for (i = NODES - 1; i > 0; i--) {
    u32 j;
    u32 swap;

    seed = lcg_next(seed);
    j = (u32)((seed >> 33) % (i + 1));
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (i = 0; i < NODES; i++) {
    struct node *item = &nodes[order[i]];
    item->next = i + 1 < NODES ? &nodes[order[i + 1]] : 0;
    item->value = (s32)(seed >> 16) - (s32)i * 977;
    item->weight = (s16)(i * 331 - 7000);
    item->visits = 0;
    item->delta = (s8)(i * 37);
    seed = lcg_next(seed);
  }
  return &nodes[order[0]];
}

/* Walk the list, reading every field and updating some on the way */
static s64 __attribute__((noinline)) walk(struct node *head, s32 bump)
{
  s64 total = 0;
  struct node *item;

  for (item = head; item; item = item->next) {
    total += item->value + item->weight + item->delta;
    item->visits++;
    if (item->visits & 1) item->value += bump;
    item->weight ^= (s16)total;
  }
  return total;
}

/* Unlink every third node so that later walks skip it */
static void __attribute__((noinline)) thin(struct node *head)
{
  struct node *item = head;
  u32 count = 0;

  while (item && item->next) {
    if (++count % 3 == 0) item->next = item->next->next;
    item = item->next;
  }
}

int main(void)
{
  struct node *head = build(0x1badcafe);
  s64 total = 0;
  s32 pass;

  for (pass = 0; pass < 6; pass++) {
    total += walk(head, pass * 5 - 9);
    if (pass == 2) thin(head);
  }
  checksum = (u64)total;
  return 0;
}
