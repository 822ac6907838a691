// =============================================================================
// rate_kernels.c : independent integer loops for rename throughput
// =============================================================================

typedef unsigned long u64;

#define N      64
#define ROUNDS 115

static u64 source[N];
static u64 target[N];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Four independent chains per element group
// -----------------------------------------------------------------------------
static void mix(u64 *acc)
{
  u64 a = acc[0];
  u64 b = acc[1];
  u64 c = acc[2];
  u64 d = acc[3];

  for (int i = 0; i < N; i += 4) {
    u64 x = source[i];
    u64 y = source[i + 1];
    u64 z = source[i + 2];
    u64 w = source[i + 3];
    a += x ^ (a >> 7);
    b ^= y + (b << 3);
    c += (z | 1) - (c >> 11);
    d ^= w + 0x9e37;
    target[i]     = a;
    target[i + 1] = b;
    target[i + 2] = c;
    target[i + 3] = d;
  }

  acc[0] = a;
  acc[1] = b;
  acc[2] = c;
  acc[3] = d;
}

// -----------------------------------------------------------------------------
// Feed the results back as the next source
// -----------------------------------------------------------------------------
static void rotate(void)
{
  for (int i = 0; i < N; i += 2) {
    source[i]     = target[i + 1] + (u64)i;
    source[i + 1] = target[i] ^ (u64)(i << 4);
  }
}

int main(void)
{
  u64 acc[4] = {1, 2, 3, 4};

  for (int i = 0; i < N; i++)
    source[i] = (u64)i * 0x9e3779b97f4a7c15ul;

  for (int r = 0; r < ROUNDS; r++) {
    mix(acc);
    rotate();
  }

  for (int k = 0; k < 4; k++)
    result[k] = acc[k];
  return 0;
}
