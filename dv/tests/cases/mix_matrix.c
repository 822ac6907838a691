// =============================================================================
// mix_matrix.c : integer matrix product, histogram and prefix sums
// =============================================================================

typedef unsigned long u64;
typedef long          s64;
typedef int           s32;

#define SIZE    12
#define BUCKETS 64
#define ROUNDS  6

static s32 a[SIZE][SIZE];
static s32 b[SIZE][SIZE];
static s64 c[SIZE][SIZE];
static u64 histogram[BUCKETS];
static s64 row_mean[SIZE];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Operands
// -----------------------------------------------------------------------------
static void fill(u64 seed)
{
  u64 x = seed;

  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      a[i][j] = (s32)(x & 0x3ff) - 512;
      b[i][j] = (s32)((x >> 20) & 0x3ff) - 512;
    }
}

// -----------------------------------------------------------------------------
// Product
// -----------------------------------------------------------------------------
static void multiply(void)
{
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      s64 sum = 0;
      for (int k = 0; k < SIZE; k++)
        sum += (s64)a[i][k] * b[k][j];
      c[i][j] = sum;
    }
}

// -----------------------------------------------------------------------------
// Histogram and prefix sums
// -----------------------------------------------------------------------------
static u64 histogram_pass(void)
{
  u64 running = 0;
  u64 peak = 0;

  for (int n = 0; n < BUCKETS; n++)
    histogram[n] = 0;
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      u64 v = (u64)c[i][j];
      histogram[(v ^ (v >> 6) ^ (v >> 12)) & (BUCKETS - 1)]++;
    }
  for (int n = 0; n < BUCKETS; n++) {
    running += histogram[n];
    histogram[n] = running;
    if (running - (n ? histogram[n - 1] : 0) > peak)
      peak = running - (n ? histogram[n - 1] : 0);
  }
  return peak;
}

// -----------------------------------------------------------------------------
// Row means and transpose
// -----------------------------------------------------------------------------
static s64 row_means(int divisor)
{
  s64 total = 0;

  for (int i = 0; i < SIZE; i++) {
    s64 sum = 0;
    for (int j = 0; j < SIZE; j++)
      sum += c[i][j];
    row_mean[i] = sum / divisor;
    total += row_mean[i];
  }
  return total;
}

static void transpose(void)
{
  for (int i = 0; i < SIZE; i++)
    for (int j = i + 1; j < SIZE; j++) {
      s32 t = a[i][j];
      a[i][j] = a[j][i];
      a[j][i] = t;
    }
}

int main(void)
{
  u64 total = 0;

  fill(0xbb67ae8584caa73bull);
  for (int r = 0; r < ROUNDS; r++) {
    multiply();
    total += histogram_pass();
    total ^= (u64)row_means(SIZE + r);
    transpose();
  }

  result[0] = total;
  result[1] = (u64)c[0][0];
  result[2] = (u64)c[SIZE - 1][SIZE - 1];
  return 0;
}
