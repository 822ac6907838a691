// =============================================================================
// mem_hash.c : chained hash table inserts, lookups and removals
// =============================================================================

typedef unsigned long u64;

#define BUCKETS 512
#define ENTRIES 480
#define ROUNDS  5

typedef struct entry {
  u64           key;
  u64           value;
  u64           hits;
  u64           round;
  struct entry *next;
} entry_t;

// Input records carry their hash, as interned keys do
typedef struct {
  u64 key;
  u64 value;
  u64 hash;
} record_t;

static entry_t *bucket[BUCKETS];
static entry_t  pool[ENTRIES];
static record_t input[ENTRIES];
static int      used;
volatile u64    result[4];

static unsigned hash(u64 key)
{
  return (unsigned)((key ^ (key >> 9)) & (BUCKETS - 1));
}

// -----------------------------------------------------------------------------
// Table operations
// -----------------------------------------------------------------------------
static void clear(void)
{
  for (int i = 0; i < BUCKETS; i += 4) {
    bucket[i] = 0;
    bucket[i + 1] = 0;
    bucket[i + 2] = 0;
    bucket[i + 3] = 0;
  }
  used = 0;
}

static entry_t *find(u64 key, unsigned h)
{
  for (entry_t *e = bucket[h]; e; e = e->next)
    if (e->key == key)
      return e;
  return 0;
}

static void insert(const record_t *record, u64 round)
{
  unsigned h = (unsigned)record->hash;
  entry_t *e = find(record->key, h);

  if (e) {
    e->hits++;
    e->value += record->value;
    e->round = round;
    return;
  }
  e = &pool[used++];
  e->key = record->key;
  e->value = record->value;
  e->hits = 1;
  e->round = round;
  e->next = bucket[h];
  bucket[h] = e;
}

static void remove(const record_t *record)
{
  u64      key = record->key;
  entry_t **link = &bucket[record->hash];

  while (*link) {
    entry_t *e = *link;
    if (e->key == key) {
      *link = e->next;
      return;
    }
    link = &e->next;
  }
}

int main(void)
{
  u64 x = 0x3c6ef372fe94f82bull;
  u64 found = 0;
  u64 sum = 0;

  for (int k = 0; k < ENTRIES; k++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    input[k].key = x & 0xfff;
    input[k].value = x >> 40;
    input[k].hash = hash(input[k].key);
  }

  for (u64 r = 0; r < ROUNDS; r++) {
    clear();
    for (int k = 0; k < ENTRIES; k++)
      insert(&input[k], r);

    // Lookups of every key, then of every key after half are removed
    for (int k = 0; k < ENTRIES; k++) {
      entry_t *e = find(input[k].key, (unsigned)input[k].hash);
      if (e) {
        e->hits++;
        sum = ((sum << 5) | (sum >> 59)) ^ e->value;
      }
    }
    for (int k = (int)(r & 1); k < ENTRIES; k += 2)
      remove(&input[k]);
    for (int k = 0; k < ENTRIES; k++) {
      entry_t *e = find(input[k].key, (unsigned)input[k].hash);
      if (e)
        found = ((found << 3) | (found >> 61)) ^ (e->hits + e->round);
    }
  }

  result[0] = found;
  result[1] = sum;
  result[2] = x;
  return 0;
}
