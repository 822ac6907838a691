// =============================================================================
// divides.c : integer and double divides with short and long quotients
// =============================================================================

volatile long   iresult[8];
volatile double fresult[4];

static const long dividends[] = {
  1, 7, 100, -100, 123456789, -987654321012l, 0x7fffffffffffffffl,
  (long)0x8000000000000000ul, 42, 65535, 3, -1
};

static const long divisors[] = {
  3, -7, 1, 13, 0, 255, -1, 1000003, 2, 0x10000, 9, 5
};

int main(void)
{
  long q = 0;
  long r = 0;
  unsigned long uq = 0;
  int wq = 0;
  double f = 1.0;
  int n = (int)(sizeof(dividends) / sizeof(dividends[0]));

  for (int i = 0; i < n; i++) {
    long a = dividends[i];
    long b = divisors[i];
    long d = (b | 1) == -1 ? 3 : (b | 1);
    q += a / d;
    r ^= a % d;
    uq += (unsigned long)a / ((unsigned long)b | 1) + (unsigned long)a % ((unsigned long)b | 1);
    int wd = ((int)b | 1) == -1 ? 5 : ((int)b | 1);
    wq += (int)a / wd + (int)((unsigned)a % ((unsigned)b | 1));
  }

  // Divide by zero and overflow are undefined in C, so they go through asm
  // to reach the defined RISC-V results.
  long zero = divisors[4];
  long minus_one = divisors[6];
  long out;
  __asm__ volatile("div %0, %1, %2" : "=r"(out) : "r"(dividends[2]), "r"(zero));
  iresult[0] = out;
  __asm__ volatile("rem %0, %1, %2" : "=r"(out) : "r"(dividends[2]), "r"(zero));
  iresult[1] = out;
  __asm__ volatile("div %0, %1, %2" : "=r"(out) : "r"(dividends[7]), "r"(minus_one));
  iresult[2] = out;
  __asm__ volatile("remw %0, %1, %2" : "=r"(out) : "r"(dividends[7]), "r"(minus_one));
  iresult[3] = out;
  iresult[4] = q;
  iresult[5] = r;
  iresult[6] = (long)uq;
  iresult[7] = wq;

  for (int i = 0; i < n; i++)
    f = f / ((double)dividends[i] * 1.0e-6 + 1.5) + 0.25;
  fresult[0] = f;
  fresult[1] = __builtin_sqrt(f * 1000.0);
  fresult[2] = 1.0 / (double)zero;
  fresult[3] = f / 3.0;
  return 0;
}
