// =============================================================================
// mix_copy.c : memory copy, compare and string scans
// =============================================================================

typedef unsigned long u64;

#define BYTES   1024
#define STRINGS 24
#define ROUNDS  7

static unsigned char source[BYTES + 16];
static unsigned char target[BYTES + 16];
static char          strings[STRINGS][48];
volatile u64         result[4];

// -----------------------------------------------------------------------------
// Buffers
// -----------------------------------------------------------------------------
static void fill(u64 seed)
{
  u64 x = seed;

  for (int i = 0; i < BYTES + 16; i++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    source[i] = (unsigned char)x;
  }
  for (int s = 0; s < STRINGS; s++) {
    int length = 8 + (int)((x >> (s & 31)) & 31);
    for (int i = 0; i < length; i++) {
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      strings[s][i] = (char)('a' + (x & 15));
    }
    strings[s][length] = 0;
  }
}

// -----------------------------------------------------------------------------
// Copies
// -----------------------------------------------------------------------------
static void copy_words(u64 *to, const u64 *from, int words)
{
  for (int i = 0; i < words; i++)
    to[i] = from[i];
}

static void copy_bytes(unsigned char *to, const unsigned char *from, int bytes)
{
  for (int i = 0; i < bytes; i++)
    to[i] = from[i];
}

// -----------------------------------------------------------------------------
// Compares
// -----------------------------------------------------------------------------
static int compare_words(const u64 *x, const u64 *y, int words)
{
  for (int i = 0; i < words; i++)
    if (x[i] != y[i])
      return i;
  return words;
}

static int compare_bytes(const unsigned char *x, const unsigned char *y, int bytes)
{
  for (int i = 0; i < bytes; i++)
    if (x[i] != y[i])
      return (int)x[i] - (int)y[i];
  return 0;
}

// -----------------------------------------------------------------------------
// String scans
// -----------------------------------------------------------------------------
static int length_of(const char *s)
{
  const char *p = s;

  while (*p)
    p++;
  return (int)(p - s);
}

static int find_char(const char *s, char c)
{
  for (int i = 0; s[i]; i++)
    if (s[i] == c)
      return i;
  return -1;
}

static void reverse(char *s, int length)
{
  for (int i = 0, j = length - 1; i < j; i++, j--) {
    char t = s[i];
    s[i] = s[j];
    s[j] = t;
  }
}

int main(void)
{
  u64 total = 0;

  fill(0xa54ff53a5f1d36f1ull);
  for (int r = 0; r < ROUNDS; r++) {
    copy_words((u64 *)target, (const u64 *)source, BYTES / 8);
    total += (u64)compare_words((const u64 *)target, (const u64 *)source, BYTES / 8);
    target[BYTES / 2 + r] ^= 0x40;
    total += (u64)compare_words((const u64 *)target, (const u64 *)source, BYTES / 8);
    copy_bytes(target + 3, source + 1 + r, BYTES / 2);
    total += (u64)(long)compare_bytes(target + 3, source + 1 + r, BYTES / 2);
    source[r] += (unsigned char)total;

    for (int s = 0; s < STRINGS; s++) {
      int length = length_of(strings[s]);
      total += (u64)length;
      total += (u64)(long)find_char(strings[s], (char)('a' + ((r + s) & 15)));
      reverse(strings[s], length);
      total ^= (u64)(long)compare_bytes((const unsigned char *)strings[s],
                                        (const unsigned char *)strings[(s + 1) % STRINGS], 8);
    }
  }

  result[0] = total;
  result[1] = (u64)target[BYTES / 2];
  return 0;
}
