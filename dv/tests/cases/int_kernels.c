// =============================================================================
// int_kernels.c : sort, CRC and multiply kernels on integer registers
// =============================================================================

typedef unsigned long u64;
typedef long          s64;
typedef unsigned int  u32;

#define N 24

static s64 table[N];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Pseudo-random fill
// -----------------------------------------------------------------------------
static u64 next_rand(u64 x)
{
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  return x;
}

// -----------------------------------------------------------------------------
// Insertion sort, data-dependent branches
// -----------------------------------------------------------------------------
static void sort(s64 *a, int n)
{
  for (int i = 1; i < n; i++) {
    s64 key = a[i];
    int j = i - 1;
    while (j >= 0 && a[j] > key) {
      a[j + 1] = a[j];
      j--;
    }
    a[j + 1] = key;
  }
}

// -----------------------------------------------------------------------------
// Bitwise CRC-32
// -----------------------------------------------------------------------------
static u32 crc32(const unsigned char *p, int n)
{
  u32 crc = 0xffffffffu;
  for (int i = 0; i < n; i++) {
    crc ^= p[i];
    for (int k = 0; k < 8; k++) {
      if (crc & 1)
        crc = (crc >> 1) ^ 0xedb88320u;
      else
        crc >>= 1;
    }
  }
  return ~crc;
}

// -----------------------------------------------------------------------------
// Multiply mix
// -----------------------------------------------------------------------------
static u64 mul_mix(const s64 *a, int n)
{
  u64 acc = 1;
  for (int i = 0; i < n; i++) {
    acc = acc * (u64)a[i] + (u64)((__int128)a[i] * acc >> 64);
    acc ^= (u64)((unsigned __int128)acc * 0x9e3779b97f4a7c15ul >> 64);
    acc += (u64)((int)acc * (int)(a[i] >> 3));
  }
  return acc;
}

int main(void)
{
  u64 seed = 0x243f6a8885a308d3ul;
  int bad = 0;

  for (int i = 0; i < N; i++) {
    seed = next_rand(seed);
    table[i] = (s64)(seed >> 40) - (1l << 23);
  }

  result[0] = mul_mix(table, N);
  sort(table, N);
  for (int i = 1; i < N; i++)
    if (table[i - 1] > table[i])
      bad = 1;

  result[1] = crc32((const unsigned char *)table, 48);
  result[2] = (u64)table[0] + (u64)table[N - 1];
  return bad;
}
