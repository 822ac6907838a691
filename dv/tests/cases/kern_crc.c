// =============================================================================
// kern_crc.c : nibble-table CRC-64 over one buffer, repeated
// =============================================================================

typedef unsigned long u64;

#define BYTES  256
#define ROUNDS 16
#define POLY   0xc96c5795d7870f42ull

static u64 words[BYTES / 8];
static u64 table[16];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Table and buffer
// -----------------------------------------------------------------------------
static void setup(void)
{
  u64 x = 0x9e3779b97f4a7c15ull;

  for (int n = 0; n < 16; n++) {
    u64 c = (u64)n;
    for (int k = 0; k < 4; k++)
      c = (c >> 1) ^ ((c & 1) ? POLY : 0);
    table[n] = c;
  }
  for (int i = 0; i < BYTES / 8; i++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    words[i] = x;
  }
}

// -----------------------------------------------------------------------------
// One pass, a nibble per step
// -----------------------------------------------------------------------------
// Every step waits on the table load of the step before, so the loop runs
// at the same pace in every pass and leaves most of the engine idle.
static u64 crc(u64 c)
{
  const unsigned char *buffer = (const unsigned char *)words;

  for (int i = 0; i < BYTES; i++) {
    c = table[(c ^ buffer[i]) & 15] ^ (c >> 4);
    c = table[c & 15] ^ (c >> 4);
  }
  return c;
}

int main(void)
{
  u64 c = ~0ull;

  setup();
  for (int r = 0; r < ROUNDS; r++)
    c = crc(c);

  result[0] = c;
  return 0;
}
