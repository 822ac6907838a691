// =============================================================================
// mem_sort.c : radix sort of records and binary searches
// =============================================================================

typedef unsigned long u64;

#define ELEMENTS 1024
#define SEARCHES 256
#define RADIX    256
#define PASSES   3
#define ROUNDS   2

typedef struct {
  u64 key;
  u64 payload;
} record_t;

static record_t data[ELEMENTS];
static record_t scratch[ELEMENTS];
static u64      count[RADIX];
volatile u64    result[4];

// -----------------------------------------------------------------------------
// One counting pass on one byte of the key, stable. The byte is loaded on its
// own, which takes the little-endian layout of RV64.
// -----------------------------------------------------------------------------
static unsigned digit(const record_t *record, int byte)
{
  return ((const unsigned char *)&record->key)[byte];
}

static void pass(record_t *to, const record_t *from, int byte)
{
  u64 position = 0;

  for (int d = 0; d < RADIX; d += 4) {
    count[d] = 0;
    count[d + 1] = 0;
    count[d + 2] = 0;
    count[d + 3] = 0;
  }
  for (int i = 0; i < ELEMENTS; i++)
    count[digit(&from[i], byte)]++;
  for (int d = 0; d < RADIX; d++) {
    u64 n = count[d];
    count[d] = position;
    position += n;
  }
  for (int i = 0; i < ELEMENTS; i++) {
    u64 slot = count[digit(&from[i], byte)]++;
    to[slot].key = from[i].key;
    to[slot].payload = from[i].payload;
  }
}

// Three passes, so the sorted records end in the scratch array
static record_t *sort(void)
{
  record_t *from = data;
  record_t *to = scratch;

  for (int p = 0; p < PASSES; p++) {
    pass(to, from, p);
    record_t *swap = from;
    from = to;
    to = swap;
  }
  return from;
}

// -----------------------------------------------------------------------------
// Searches
// -----------------------------------------------------------------------------
static const record_t *search(const record_t *sorted, u64 key)
{
  const record_t *low = sorted;
  u64             length = ELEMENTS;

  while (length > 0) {
    u64 half = length >> 1;
    if (low[half].key < key) {
      low += half + 1;
      length -= half + 1;
    } else {
      length = half;
    }
  }
  return low;
}

int main(void)
{
  u64 x = 0x9b05688c2b3e6c1full;
  u64 total = 0;

  for (int r = 0; r < ROUNDS; r++) {
    for (int i = 0; i < ELEMENTS; i++) {
      x = x * 6364136223846793005ull + 1442695040888963407ull;
      data[i].key = x >> 40;
      data[i].payload = (u64)i;
    }

    record_t *sorted = sort();
    for (int s = 0; s < SEARCHES; s++) {
      const record_t *found = search(sorted, sorted[(s * 5) & (ELEMENTS - 1)].key + (u64)(s & 1));
      if (found < sorted + ELEMENTS)
        total += found->payload;
    }
    for (int i = 1; i < ELEMENTS; i++)
      total += (sorted[i].key < sorted[i - 1].key) + sorted[i].payload;
  }

  result[0] = total;
  result[1] = x;
  return 0;
}
