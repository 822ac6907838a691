// =============================================================================
// mem_copy.c : memcpy, memmove, memset, strcpy, strlen and compares
// =============================================================================

typedef unsigned long u64;

#define WORDS   512
#define STRINGS 32
#define LENGTH  64
#define ROUNDS  8

static u64  source[WORDS];
static u64  target[WORDS + 8];
static char text[STRINGS][LENGTH];
static char copy[STRINGS][LENGTH];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Library routines, written out so the compiler emits no calls. The word
// loops take four words a pass, as library code does.
// -----------------------------------------------------------------------------
static void copy_words(u64 *to, const u64 *from, int words)
{
  for (int i = 0; i < words; i += 4) {
    u64 a = from[i];
    u64 b = from[i + 1];
    u64 c = from[i + 2];
    u64 d = from[i + 3];
    to[i] = a;
    to[i + 1] = b;
    to[i + 2] = c;
    to[i + 3] = d;
  }
}

// Overlapping copy to a higher address, so it runs from the top down
static void move_up(u64 *buffer, int words, int shift)
{
  for (int i = words - 1; i >= 0; i--)
    buffer[i + shift] = buffer[i];
}

static void set_words(u64 *to, u64 value, int words)
{
  for (int i = 0; i < words; i += 4) {
    to[i] = value;
    to[i + 1] = value;
    to[i + 2] = value;
    to[i + 3] = value;
  }
}

static int compare_words(const u64 *x, const u64 *y, int words)
{
  for (int i = 0; i < words; i++)
    if (x[i] != y[i])
      return x[i] < y[i] ? -1 : 1;
  return 0;
}

static u64 sum_words(const u64 *x, int words)
{
  u64 even = 0;
  u64 odd = 0;

  for (int i = 0; i < words; i += 2) {
    even += x[i];
    odd ^= x[i + 1];
  }
  return even + odd;
}

static int string_length(const char *s)
{
  int n = 0;

  while (s[n])
    n++;
  return n;
}

static char *string_copy(char *to, const char *from)
{
  char *t = to;

  while ((*t++ = *from++) != 0)
    ;
  return to;
}

static int string_compare(const char *x, const char *y)
{
  while (*x && *x == *y) {
    x++;
    y++;
  }
  return (unsigned char)*x - (unsigned char)*y;
}

int main(void)
{
  u64 x = 0x510e527fade682d1ull;
  u64 total = 0;

  for (int i = 0; i < WORDS; i++) {
    x = x * 6364136223846793005ull + 1442695040888963407ull;
    source[i] = x;
  }
  for (int s = 0; s < STRINGS; s++) {
    int length = 16 + (int)((source[s] >> 7) & 31);
    for (int i = 0; i < length; i++)
      text[s][i] = (char)('a' + ((source[s + i] >> 3) & 7));
    text[s][length] = 0;
  }

  for (int r = 0; r < ROUNDS; r++) {
    copy_words(target, source, WORDS);
    total += sum_words(target, WORDS);
    move_up(target, WORDS / 2, 8);
    total += (u64)compare_words(target + 8, source, WORDS / 2) + 2;
    copy_words(source, target + 8, WORDS);
    set_words(target, total, WORDS / 4);

    for (int s = 0; s < STRINGS; s++) {
      string_copy(copy[s], text[s]);
      total += (u64)string_length(copy[s]);
      copy[s][(s + r) & 15] = 'z';
      total += (u64)(string_compare(copy[s], text[s]) & 0xff);
      total += (u64)string_length(text[(s + r) & (STRINGS - 1)]);
    }
  }

  result[0] = total;
  result[1] = sum_words(source, WORDS);
  return 0;
}
