// Linked list kept in a static pool

#include <stdint.h>

#define POOL_SIZE 96

struct node {
  struct node *next;
  int32_t key;
  uint8_t tag;
  uint8_t visits;
  uint16_t weight;
};

struct node pool[POOL_SIZE];
struct node *free_list;
struct node *head;
uint32_t trace[8];

static struct node *allocate(void) {
  struct node *item = free_list;
  if (item) free_list = item->next;
  return item;
}

static void release(struct node *item) {
  item->next = free_list;
  free_list = item;
}

static void insert_sorted(int32_t key, uint8_t tag) {
  struct node *item = allocate();
  if (!item) return;
  item->key = key;
  item->tag = tag;
  item->visits = 0;
  item->weight = (uint16_t)(key * 3);
  struct node **link = &head;
  while (*link && (*link)->key < key) {
    (*link)->visits++;
    link = &(*link)->next;
  }
  item->next = *link;
  *link = item;
}

static int remove_matching(uint8_t mask) {
  int removed = 0;
  struct node **link = &head;
  while (*link) {
    struct node *item = *link;
    if ((item->tag & mask) == mask) {
      *link = item->next;
      release(item);
      removed++;
    } else {
      link = &item->next;
    }
  }
  return removed;
}

static void reverse(void) {
  struct node *previous = 0;
  while (head) {
    struct node *next = head->next;
    head->next = previous;
    previous = head;
    head = next;
  }
  head = previous;
}

int main(void) {
  for (int index = 0; index < POOL_SIZE; index++) release(&pool[index]);

  uint32_t state = 0x1F2E3D4Cu;
  for (int round = 0; round < 3; round++) {
    for (int index = 0; index < 40; index++) {
      state = state * 69069u + 1u;
      insert_sorted((int32_t)(state >> 20) - 2000, (uint8_t)(state >> 8));
    }
    trace[round] = (uint32_t)remove_matching((uint8_t)(1u << round | 1u));
  }
  reverse();

  uint32_t sum = 0;
  int count = 0;
  for (struct node *item = head; item; item = item->next) {
    sum = sum * 7u + (uint32_t)item->key + item->visits + item->weight;
    item->weight ^= (uint16_t)count;
    count++;
  }
  trace[4] = (uint32_t)count;
  trace[5] = sum;
  return (int)sum;
}
