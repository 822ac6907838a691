// =============================================================================
// branch_latency.c : branches on divide and load results
// =============================================================================

typedef unsigned long u64;

#define ENTRIES 256
#define ROUNDS  2

static u64  values[ENTRIES];
static u64  divisors[ENTRIES];
static u64  links[ENTRIES];
static u64  high[ENTRIES];
static u64  low[ENTRIES];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Operands
// -----------------------------------------------------------------------------
static void fill(u64 seed)
{
  u64 x = seed;

  for (int i = 0; i < ENTRIES; i++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    values[i] = x >> 8;
    divisors[i] = (x & 0xfff) + 3;
    links[i] = (x >> 20) & (ENTRIES - 1);
  }
}

// -----------------------------------------------------------------------------
// Branches on quotients
// -----------------------------------------------------------------------------
// Each branch waits for a divide, while the independent sums behind it are
// ready to rename.
static u64 on_divides(int round)
{
  u64 sum = 0;
  u64 mix = (u64)round;

  for (int i = 0; i < ENTRIES; i++) {
    u64 q = values[i] / divisors[i];
    if (q & 1)
      high[i] += q;
    else
      low[i] ^= q;
    sum += (u64)i * 3;
    mix ^= sum + (mix << 1);
    sum += mix >> 3;
  }
  return sum ^ mix;
}

// -----------------------------------------------------------------------------
// Branches on a chain of loads
// -----------------------------------------------------------------------------
static u64 on_loads(int round)
{
  u64 at = (u64)round;
  u64 sum = 0;
  u64 mix = 1;

  for (int i = 0; i < ENTRIES; i++) {
    at = links[at];
    if (at & 2)
      high[at] += (u64)i;
    else
      low[at] -= (u64)i;
    sum += (u64)i << 1;
    mix = (mix << 3) ^ (mix >> 5) ^ sum;
  }
  return sum + mix + at;
}

int main(void)
{
  u64 total = 0;

  fill(0x510e527fade682d1ull);
  for (int r = 0; r < ROUNDS; r++) {
    total += on_divides(r);
    total ^= on_loads(r);
  }

  result[0] = total;
  result[1] = high[0] ^ low[ENTRIES - 1];
  return 0;
}
