// =============================================================================
// mix_tree.c : binary search tree and linked list walks
// =============================================================================

typedef unsigned long u64;

#define NODES   384
#define LOOKUPS 512
#define ROUNDS  2

typedef struct node {
  u64          key;
  struct node *left;
  struct node *right;
  struct node *next;
} node_t;

static node_t  pool[NODES];
static node_t *stack[NODES];
volatile u64   result[4];

static u64 next_random(u64 *state)
{
  u64 x = *state;

  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

// -----------------------------------------------------------------------------
// Tree build
// -----------------------------------------------------------------------------
static node_t *build(u64 *state, int count)
{
  node_t *root = 0;

  for (int i = 0; i < count; i++) {
    node_t *n = &pool[i];
    node_t **link = &root;

    n->key = next_random(state) & 0xffff;
    n->left = 0;
    n->right = 0;
    n->next = 0;
    while (*link) {
      if (n->key < (*link)->key)
        link = &(*link)->left;
      else
        link = &(*link)->right;
    }
    *link = n;
  }
  return root;
}

// -----------------------------------------------------------------------------
// Lookups
// -----------------------------------------------------------------------------
static u64 lookup(const node_t *root, u64 *state, int count)
{
  u64 found = 0;
  u64 steps = 0;

  for (int i = 0; i < count; i++) {
    u64 key = next_random(state) & 0xffff;
    const node_t *n = root;

    while (n && n->key != key) {
      n = (key < n->key) ? n->left : n->right;
      steps++;
    }
    if (n)
      found++;
  }
  return (found << 32) + steps;
}

// -----------------------------------------------------------------------------
// In-order thread into a list
// -----------------------------------------------------------------------------
static node_t *thread_list(node_t *root)
{
  node_t  head = { 0, 0, 0, 0 };
  node_t *tail = &head;
  node_t *n = root;
  int     depth = 0;

  while (n || depth > 0) {
    while (n) {
      stack[depth++] = n;
      n = n->left;
    }
    n = stack[--depth];
    tail->next = n;
    tail = n;
    n = n->right;
  }
  tail->next = 0;
  return head.next;
}

// -----------------------------------------------------------------------------
// List walks
// -----------------------------------------------------------------------------
static u64 walk(const node_t *list)
{
  u64 sum = 0;
  u64 runs = 0;
  u64 last = 0;

  for (const node_t *n = list; n; n = n->next) {
    sum += n->key;
    if (n->key != last + 1)
      runs++;
    last = n->key;
  }
  return sum ^ (runs << 40);
}

static node_t *drop_odd(node_t *list)
{
  node_t **link = &list;

  while (*link) {
    if ((*link)->key & 1)
      *link = (*link)->next;
    else
      link = &(*link)->next;
  }
  return list;
}

int main(void)
{
  u64 state = 0x6a09e667f3bcc909ull;
  u64 total = 0;

  for (int r = 0; r < ROUNDS; r++) {
    node_t *root = build(&state, NODES);
    node_t *list;

    total += lookup(root, &state, LOOKUPS);
    list = thread_list(root);
    total ^= walk(list);
    list = drop_odd(list);
    total += walk(list);
  }

  result[0] = total;
  result[1] = state;
  return 0;
}
