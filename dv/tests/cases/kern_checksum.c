// =============================================================================
// kern_checksum.c : Fletcher, FNV and rotate-xor checksums over a buffer
// =============================================================================

typedef unsigned long u64;
typedef unsigned int  u32;

#define WORDS  512
#define PASSES 5

static u64 buffer[WORDS];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Buffer fill
// -----------------------------------------------------------------------------
static void fill(u64 seed)
{
  u64 x = seed;

  for (int i = 0; i < WORDS; i++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    buffer[i] = x;
  }
}

// -----------------------------------------------------------------------------
// Fletcher-64 over 32-bit halves
// -----------------------------------------------------------------------------
static u64 fletcher(const u64 *data, int n)
{
  u64 sum_a = 0;
  u64 sum_b = 0;

  for (int i = 0; i < n; i++) {
    u64 w = data[i];
    sum_a += (u32)w;
    sum_b += sum_a;
    sum_a += w >> 32;
    sum_b += sum_a;
    if (sum_a >= 0xffffffffull)
      sum_a -= 0xffffffffull;
    if (sum_b >= 0xffffffffull)
      sum_b -= 0xffffffffull;
  }
  return (sum_b << 32) | sum_a;
}

// -----------------------------------------------------------------------------
// Byte-wise FNV-1a on two interleaved lanes
// -----------------------------------------------------------------------------
static u64 fnv(const u64 *data, int n)
{
  const unsigned char *bytes = (const unsigned char *)data;
  u64 even = 0xcbf29ce484222325ull;
  u64 odd = 0x84222325cbf29ce4ull;

  for (int i = 0; i < 8 * n; i += 2) {
    even ^= bytes[i];
    odd ^= bytes[i + 1];
    even *= 0x100000001b3ull;
    odd *= 0x100000001b3ull;
  }
  return even ^ (odd << 1);
}

// -----------------------------------------------------------------------------
// Rotate-xor with four accumulators, folded into the buffer
// -----------------------------------------------------------------------------
static u64 rotate_xor(u64 *data, int n)
{
  u64 h0 = 1;
  u64 h1 = 2;
  u64 h2 = 3;
  u64 h3 = 4;

  for (int i = 0; i < n; i += 4) {
    h0 = ((h0 << 5) | (h0 >> 59)) ^ data[i];
    h1 = ((h1 << 11) | (h1 >> 53)) + data[i + 1];
    h2 = ((h2 << 17) | (h2 >> 47)) ^ data[i + 2];
    h3 = ((h3 << 23) | (h3 >> 41)) - data[i + 3];
    data[i] += h1;
    data[i + 2] ^= h3;
  }
  return h0 ^ h1 ^ h2 ^ h3;
}

int main(void)
{
  u64 total = 0;

  fill(0x2545f4914f6cdd1dull);
  for (int p = 0; p < PASSES; p++) {
    total += fletcher(buffer, WORDS);
    total ^= rotate_xor(buffer, WORDS);
    if ((p & 3) == 3)
      total += fnv(buffer, WORDS / 8);
  }

  result[0] = total;
  result[1] = buffer[0];
  result[2] = buffer[WORDS - 1];
  return 0;
}
