// =============================================================================
// mem_list.c : least-recently-used cache with an index and a linked list
// =============================================================================

typedef unsigned long u64;

#define LINES    64
#define KEYS     256
#define WORDS    4
#define REQUESTS 4096
#define ROUNDS   2
#define INTERVAL 96

typedef struct line {
  u64          key;
  u64          uses;
  u64          stamp;
  u64          dirty;
  struct line *prev;
  struct line *next;
  u64          data[WORDS];
} line_t;

static line_t  lines[LINES];
static line_t *index[KEYS];
static line_t *head;
static line_t *tail;
static u64     backing[KEYS][WORDS];
volatile u64   result[4];

// -----------------------------------------------------------------------------
// List operations
// -----------------------------------------------------------------------------
static void unlink_line(line_t *n)
{
  if (n->prev)
    n->prev->next = n->next;
  else
    head = n->next;
  if (n->next)
    n->next->prev = n->prev;
  else
    tail = n->prev;
}

static void push_front(line_t *n)
{
  n->prev = 0;
  n->next = head;
  if (head)
    head->prev = n;
  else
    tail = n;
  head = n;
}

// Every line starts empty, under a key outside the index
static void reset(void)
{
  head = 0;
  tail = 0;
  for (int k = 0; k < KEYS; k++)
    index[k] = 0;
  for (int i = 0; i < LINES; i++) {
    lines[i].key = KEYS;
    lines[i].uses = 0;
    lines[i].stamp = 0;
    lines[i].dirty = 0;
    push_front(&lines[i]);
  }
}

// -----------------------------------------------------------------------------
// One request, a read or a write of the first word. A miss writes back the
// least recently used line if it is dirty and fills it from the backing store. A hit moves its line to the front only when the
// line was last moved more than INTERVAL requests ago, to save list updates
// on the hottest lines.
// -----------------------------------------------------------------------------
static u64 access(u64 key, u64 stamp, int write)
{
  line_t *n = index[key];
  u64    *from;
  u64    *to;

  if (n) {
    n->uses++;
    if (write) {
      n->data[0] += stamp;
      n->dirty = 1;
    }
    if (stamp - n->stamp > INTERVAL) {
      n->stamp = stamp;
      unlink_line(n);
      push_front(n);
    }
    return n->data[0] + n->data[1] + n->data[2] + n->data[3];
  }

  n = tail;
  unlink_line(n);
  if (n->key < KEYS)
    index[n->key] = 0;
  if (n->dirty) {
    to = backing[n->key];
    to[0] = n->data[0];
    to[1] = n->data[1];
    to[2] = n->data[2];
    to[3] = n->data[3];
  }
  from = backing[key];
  n->data[0] = from[0];
  n->data[1] = from[1];
  n->data[2] = from[2];
  n->data[3] = from[3];
  n->key = key;
  n->uses = 1;
  n->stamp = stamp;
  n->dirty = 0;
  index[key] = n;
  push_front(n);
  return 0;
}

int main(void)
{
  u64 x = 0xbb67ae8584caa73bull;
  u64 sum = 0;
  u64 uses = 0;

  for (int k = 0; k < KEYS; k++)
    for (int w = 0; w < WORDS; w++)
      backing[k][w] = (u64)(k * WORDS + w);

  // Skewed keys from a linear congruential generator, so 32 lines are asked
  // for most, and one request in eight a write
  for (int r = 0; r < ROUNDS; r++) {
    reset();
    for (int i = 0; i < REQUESTS; i++) {
      u64 key;
      u64 value;

      x = x * 6364136223846793005ull + 1442695040888963407ull;
      key = x >> 59;
      if (((x >> 20) & 7) == 0)
        key += 32 + ((x >> 24) & 127);
      value = access(key, (u64)i, ((x >> 30) & 7) == 0);
      sum += value;
    }
    for (line_t *n = head; n; n = n->next)
      uses += n->uses;
  }

  result[0] = uses;
  result[1] = sum;
  return 0;
}
