// =============================================================================
// kern_chase.c : linked lists built in shuffled order and walked
// =============================================================================

typedef unsigned long u64;

#define NODES  512
#define LISTS  4
#define WALKS  6

struct node {
  struct node *next;
  u64          value;
};

static struct node pool[NODES];
static int         order[NODES];
static struct node *head[LISTS];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Fisher-Yates shuffle with masked draws, no divide
// -----------------------------------------------------------------------------
static void shuffle(u64 seed)
{
  u64 x = seed;
  int mask = NODES - 1;

  for (int i = 0; i < NODES; i++)
    order[i] = i;
  for (int i = NODES - 1; i > 0; i--) {
    int j;
    while ((mask >> 1) >= i)
      mask >>= 1;
    do {
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      j = (int)(x & (u64)mask);
    } while (j > i);
    int t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
}

// Consecutive shuffled nodes go round-robin onto the lists
static void build(void)
{
  struct node *tail[LISTS];

  for (int l = 0; l < LISTS; l++) {
    head[l] = 0;
    tail[l] = 0;
  }
  for (int i = 0; i < NODES; i++) {
    struct node *n = &pool[order[i]];
    int l = i & (LISTS - 1);
    n->next = 0;
    n->value = (u64)order[i] * 0x9e3779b97f4a7c15ull;
    if (tail[l])
      tail[l]->next = n;
    else
      head[l] = n;
    tail[l] = n;
  }
}

// -----------------------------------------------------------------------------
// Walks of every list at once
// -----------------------------------------------------------------------------
static u64 walk(void)
{
  struct node *a = head[0];
  struct node *b = head[1];
  struct node *c = head[2];
  struct node *d = head[3];
  u64 sum = 0;
  u64 mix = 0;

  while (a && b && c && d) {
    sum += a->value + b->value;
    mix ^= c->value - d->value;
    a = a->next;
    b = b->next;
    c = c->next;
    d = d->next;
  }
  return sum ^ (mix << 1);
}

static void bump(struct node *n, u64 step)
{
  for (; n; n = n->next)
    n->value += step;
}

int main(void)
{
  u64 total = 0;

  shuffle(0x5851f42d4c957f2dull);
  build();
  for (int w = 0; w < WALKS; w++) {
    total += walk();
    bump(head[w & (LISTS - 1)], (u64)w + 1);
  }

  shuffle(0x14057b7ef767814full);
  build();
  for (int w = 0; w < WALKS; w++)
    total ^= walk() + (u64)w;

  result[0] = total;
  return 0;
}
