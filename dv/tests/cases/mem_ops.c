// =============================================================================
// mem_ops.c : loads and stores of every width and sign
// =============================================================================

typedef unsigned long u64;

static signed char    bytes[64];
static short          halves[32];
static int            words[16];
static long           dwords[8];
static double         reals[8];
volatile u64          result[4];

struct record {
  long  key;
  int   count;
  short flags;
  char  tag;
};

static struct record recs[6];

int main(void)
{
  u64 sum = 0;

  // Fill
  for (int i = 0; i < 64; i++)
    bytes[i] = (signed char)(i * 37 - 100);
  for (int i = 0; i < 32; i++)
    halves[i] = (short)(bytes[2 * i] * 300 + bytes[2 * i + 1]);
  for (int i = 0; i < 16; i++)
    words[i] = halves[2 * i] * 70001 - halves[2 * i + 1];
  for (int i = 0; i < 8; i++) {
    dwords[i] = (long)words[2 * i] * words[2 * i + 1];
    reals[i] = (double)dwords[i] * 0.25;
  }

  // Read back through other widths
  const unsigned char *ub = (const unsigned char *)dwords;
  const unsigned short *uh = (const unsigned short *)words;
  const unsigned int *uw = (const unsigned int *)dwords;
  for (int i = 0; i < 64; i++)
    sum += ub[i];
  for (int i = 0; i < 32; i++)
    sum = sum * 3 + uh[i];
  for (int i = 0; i < 16; i++)
    sum ^= (u64)uw[i] << (i & 31);

  // Records with a store followed by a load of the same word
  for (int i = 0; i < 6; i++) {
    recs[i].key = dwords[i] ^ (long)sum;
    recs[i].count = words[i];
    recs[i].flags = halves[i];
    recs[i].tag = bytes[i];
    sum += (u64)recs[i].key + (u64)recs[i].count + (u64)recs[i].flags + (u64)recs[i].tag;
  }

  // Overlapping byte copy backwards
  for (int i = 62; i >= 0; i--)
    bytes[i + 1] = bytes[i];

  double r = 0.0;
  for (int i = 0; i < 8; i++) {
    reals[i] = reals[i] + reals[(i + 3) & 7];
    r += reals[i];
  }

  result[0] = sum;
  result[1] = (u64)bytes[17] + (u64)halves[9];
  result[2] = (u64)(long)r;
  result[3] = (u64)recs[5].key;
  return 0;
}
