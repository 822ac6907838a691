// =============================================================================
// calls.c : recursion, indirect calls and a jump table
// =============================================================================

typedef long (*op_fn)(long, long);

volatile long result[4];

// -----------------------------------------------------------------------------
// Calls
// -----------------------------------------------------------------------------
__attribute__((noinline)) static long fib(long n)
{
  return n < 2 ? n : fib(n - 1) + fib(n - 2);
}

__attribute__((noinline)) static long op_add(long a, long b) { return a + b; }
__attribute__((noinline)) static long op_sub(long a, long b) { return a - b; }
__attribute__((noinline)) static long op_mix(long a, long b) { return (a << 3) ^ b; }
__attribute__((noinline)) static long op_min(long a, long b) { return a < b ? a : b; }

static op_fn const ops[4] = {op_add, op_sub, op_mix, op_min};

__attribute__((noinline)) static long decode(unsigned v, long acc)
{
  switch (v % 7) {
  case 0:  return acc + 11;
  case 1:  return acc * 3;
  case 2:  return acc - (long)v;
  case 3:  return acc ^ 0x5a5a;
  case 4:  return acc >> 1;
  case 5:  return acc | 0x100;
  default: return -acc;
  }
}

int main(void)
{
  unsigned state = 12345;
  long acc = 7;

  result[0] = fib(11);

  for (int i = 0; i < 40; i++) {
    state = state * 1103515245u + 12345u;
    acc = ops[(state >> 16) & 3](acc, (long)(state >> 8));
    acc = decode(state >> 20, acc);
  }
  result[1] = acc;
  return 0;
}
