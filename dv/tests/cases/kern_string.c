// =============================================================================
// kern_string.c : byte loops over generated text
// =============================================================================

typedef unsigned long u64;

#define TEXT   1024
#define ROUNDS 1

static char text[TEXT + 1];
static char upper[TEXT + 1];
static u64  histogram[32];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Text of lower-case words separated by blanks
// -----------------------------------------------------------------------------
static void make_text(u64 seed)
{
  u64 x = seed;

  for (int i = 0; i < TEXT; i++) {
    x = x * 2862933555777941757ull + 3037000493ull;
    int v = (int)((x >> 33) % 32u);
    text[i] = (v >= 26) ? ' ' : (char)('a' + v);
  }
  text[TEXT] = 0;
}

static int length(const char *s)
{
  int n = 0;

  while (s[n])
    n++;
  return n;
}

static void to_upper(char *dst, const char *src)
{
  int i = 0;

  for (; src[i]; i++) {
    char c = src[i];
    dst[i] = (c >= 'a' && c <= 'z') ? (char)(c - 32) : c;
  }
  dst[i] = 0;
}

static int compare(const char *a, const char *b)
{
  while (*a && (*a | 32) == (*b | 32)) {
    a++;
    b++;
  }
  return (*a | 32) - (*b | 32);
}

// -----------------------------------------------------------------------------
// Word count and letter histogram
// -----------------------------------------------------------------------------
static int count_words(const char *s)
{
  int words = 0;
  int inside = 0;

  for (int i = 0; s[i]; i++) {
    int letter = s[i] != ' ';
    words += letter & !inside;
    inside = letter;
  }
  return words;
}

static void letters(const char *s)
{
  for (int i = 0; s[i]; i++)
    histogram[s[i] & 31]++;
}

// -----------------------------------------------------------------------------
// Occurrences of a short pattern
// -----------------------------------------------------------------------------
static int find_all(const char *s, int n, const char *pattern, int m)
{
  int found = 0;

  for (int i = 0; i + m <= n; i++) {
    int k = 0;
    while (k < m && s[i + k] == pattern[k])
      k++;
    found += (k == m);
  }
  return found;
}

int main(void)
{
  u64 total = 0;

  for (int r = 0; r < ROUNDS; r++) {
    make_text(0x9e3779b97f4a7c15ull + (u64)r);
    int n = length(text);
    to_upper(upper, text);
    total += (u64)n;
    total = total * 33 + (u64)(compare(text, upper) + 1000);
    total += (u64)count_words(upper);
    letters(text);
    total += (u64)find_all(text, n, "ab", 2) << 16;
  }

  for (int i = 0; i < 32; i++)
    total += histogram[i] << (i & 7);
  result[0] = total;
  return 0;
}
