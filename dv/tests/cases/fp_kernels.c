// =============================================================================
// fp_kernels.c : dot product, polynomial and Newton kernels in double
// =============================================================================

#define N 20

static double xs[N];
static double ys[N];
volatile double result[6];
volatile long   counts[2];

// -----------------------------------------------------------------------------
// Kernels
// -----------------------------------------------------------------------------
static double dot(const double *a, const double *b, int n)
{
  double acc = 0.0;
  for (int i = 0; i < n; i++)
    acc = __builtin_fma(a[i], b[i], acc);
  return acc;
}

static double horner(double x)
{
  static const double c[6] = {1.0, -0.5, 0.125, -0.0208333, 0.0026041, -0.00026};
  double r = c[5];
  for (int i = 4; i >= 0; i--)
    r = r * x + c[i];
  return r;
}

static double newton_sqrt(double v)
{
  double x = v > 1.0 ? v * 0.5 : 1.0;
  for (int i = 0; i < 6; i++)
    x = 0.5 * (x + v / x);
  return x;
}

int main(void)
{
  long above = 0;
  double lo = 1.0e30;
  double hi = -1.0e30;

  for (int i = 0; i < N; i++) {
    xs[i] = (double)(i * 7 % 11) - 3.25;
    ys[i] = 1.0 / (double)(i + 1);
  }

  result[0] = dot(xs, ys, N);

  for (int i = 0; i < N; i++) {
    double p = horner(xs[i] * 0.125);
    if (p > 1.0)
      above++;
    lo = __builtin_fmin(lo, p);
    hi = __builtin_fmax(hi, p);
  }
  result[1] = lo;
  result[2] = hi;

  result[3] = newton_sqrt(37.0);
  result[4] = __builtin_sqrt(37.0 + result[0] * result[0]);
  result[5] = -__builtin_fabs(result[4] - result[3]);
  counts[0] = above;
  counts[1] = (long)(result[4] * 1000.0);
  return 0;
}
