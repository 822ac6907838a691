// =============================================================================
// fp_stream.c : long FP loops beside integer work for port fences
// =============================================================================

typedef unsigned long u64;

#define N      256
#define ROUNDS 24

static double x[N];
static double y[N];
static double z[N];
static u64    counts[16];
volatile u64  result[4];

// -----------------------------------------------------------------------------
// Operands
// -----------------------------------------------------------------------------
static void fill(u64 seed)
{
  u64 s = seed;

  for (int i = 0; i < N; i++) {
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    x[i] = (double)(s & 0xffff) * 0.001 + 1.0;
    y[i] = (double)((s >> 16) & 0xffff) * 0.002 + 0.5;
    z[i] = 0.0;
  }
}

// -----------------------------------------------------------------------------
// Loops
// -----------------------------------------------------------------------------
static void axpy(double a)
{
  for (int i = 0; i < N; i++)
    z[i] = a * x[i] + y[i];
}

static double dot(void)
{
  double even = 0.0;
  double odd = 0.0;

  for (int i = 0; i < N; i += 2) {
    even += z[i] * x[i];
    odd += z[i + 1] * y[i + 1];
  }
  return even + odd;
}

static void scale(double d)
{
  double inverse = 1.0 / d;

  for (int i = 0; i < N; i++) {
    y[i] = y[i] * inverse + 0.25;
    counts[(u64)y[i] & 15]++;
  }
}

int main(void)
{
  double total = 0.0;

  fill(0x9b05688c2b3e6c1full);
  for (int r = 0; r < ROUNDS; r++) {
    axpy(1.0 + (double)r * 0.125);
    total += dot();
    scale(1.5 + total * 1e-9);
    if ((r & 3) == 3)
      total = __builtin_sqrt(total);
  }

  result[0] = (u64)total;
  result[1] = counts[0] + counts[7];
  return 0;
}
