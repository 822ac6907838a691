// =============================================================================
// kern_sort.c : merge sort, radix sort and insertion sort of keys
// =============================================================================

typedef unsigned long u64;
typedef long          s64;

#define KEYS   192
#define ROUNDS 1

static s64 keys[KEYS];
static s64 scratch[KEYS];
static u64 count[256];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Key fill
// -----------------------------------------------------------------------------
static void fill(u64 seed)
{
  u64 x = seed;

  for (int i = 0; i < KEYS; i++) {
    x = x * 6364136223846793005ull + 1442695040888963407ull;
    keys[i] = (s64)(x >> 20) - (1l << 42);
  }
}

// -----------------------------------------------------------------------------
// Bottom-up merge sort
// -----------------------------------------------------------------------------
static void merge_sort(s64 *a, s64 *tmp, int n)
{
  for (int width = 1; width < n; width *= 2) {
    for (int lo = 0; lo < n; lo += 2 * width) {
      int mid = lo + width < n ? lo + width : n;
      int hi = lo + 2 * width < n ? lo + 2 * width : n;
      int i = lo;
      int j = mid;
      int k = lo;

      while (i < mid && j < hi)
        tmp[k++] = (a[i] <= a[j]) ? a[i++] : a[j++];
      while (i < mid)
        tmp[k++] = a[i++];
      while (j < hi)
        tmp[k++] = a[j++];
    }
    for (int k = 0; k < n; k++)
      a[k] = tmp[k];
  }
}

// -----------------------------------------------------------------------------
// LSD radix sort on the low 16 bits, eight bits a pass
// -----------------------------------------------------------------------------
static void radix_sort(s64 *a, s64 *tmp, int n)
{
  for (int shift = 0; shift < 16; shift += 8) {
    u64 sum = 0;

    for (int d = 0; d < 256; d++)
      count[d] = 0;
    for (int i = 0; i < n; i++)
      count[((u64)a[i] >> shift) & 255]++;
    for (int d = 0; d < 256; d++) {
      u64 c = count[d];
      count[d] = sum;
      sum += c;
    }
    for (int i = 0; i < n; i++)
      tmp[count[((u64)a[i] >> shift) & 255]++] = a[i];
    for (int i = 0; i < n; i++)
      a[i] = tmp[i];
  }
}

// -----------------------------------------------------------------------------
// Insertion sort of short runs
// -----------------------------------------------------------------------------
static void insertion_runs(s64 *a, int n, int run)
{
  for (int base = 0; base < n; base += run) {
    for (int i = base + 1; i < base + run; i++) {
      s64 key = a[i];
      int j = i - 1;
      while (j >= base && a[j] > key) {
        a[j + 1] = a[j];
        j--;
      }
      a[j + 1] = key;
    }
  }
}

static u64 check_order(const s64 *a, int n)
{
  u64 inversions = 0;
  u64 sum = 0;

  for (int i = 1; i < n; i++) {
    inversions += a[i - 1] > a[i];
    sum = sum * 31 + (u64)a[i];
  }
  return (inversions << 48) ^ sum;
}

int main(void)
{
  u64 total = 0;

  for (int r = 0; r < ROUNDS; r++) {
    fill(0x853c49e6748fea9bull + (u64)r);
    merge_sort(keys, scratch, KEYS);
    total += check_order(keys, KEYS);

    fill(0xda3e39cb94b95bdbull + (u64)r);
    radix_sort(keys, scratch, KEYS);
    total ^= check_order(keys, KEYS);

    fill(0x2545f4914f6cdd1dull + (u64)r);
    insertion_runs(keys, KEYS, 8);
    total += check_order(keys, KEYS);
  }

  result[0] = total;
  result[1] = (u64)keys[0];
  return 0;
}
