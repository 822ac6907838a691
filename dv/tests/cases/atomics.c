// =============================================================================
// atomics.c : LR/SC and AMO instructions of RV64A in ordinary code
// =============================================================================

typedef unsigned long u64;
typedef long          s64;
typedef unsigned int  u32;
typedef int           s32;

#define ROUNDS 40

static volatile u32 lock;
static volatile u64 counter;
static volatile u32 counter_w;
static volatile s64 extreme[4];
static volatile s32 extreme_w[4];
static volatile u64 bits;
static u64 table[16];
volatile u64 result[4];

// -----------------------------------------------------------------------------
// Spin lock on amoswap, released by a plain store
// -----------------------------------------------------------------------------
static void acquire(volatile u32 *l)
{
  u32 old;

  do {
    __asm__ volatile("amoswap.w.aq %0, %2, %1" : "=r"(old), "+A"(*l) : "r"(1u) : "memory");
  } while (old != 0);
}

static void release(volatile u32 *l)
{
  __asm__ volatile("fence rw, w" ::: "memory");
  *l = 0;
}

// -----------------------------------------------------------------------------
// Compare-and-swap on LR/SC, doubleword and word
// -----------------------------------------------------------------------------
static int cas_d(volatile u64 *p, u64 expect, u64 desired)
{
  u64 seen;
  u64 fail;

  __asm__ volatile("1: lr.d %0, %2\n"
                   "   bne %0, %3, 2f\n"
                   "   sc.d %1, %4, %2\n"
                   "   bnez %1, 1b\n"
                   "2:"
                   : "=&r"(seen), "=&r"(fail), "+A"(*p)
                   : "r"(expect), "r"(desired)
                   : "memory");
  return seen == expect;
}

static int cas_w(volatile u32 *p, u32 expect, u32 desired)
{
  s64 seen;
  u64 fail;

  __asm__ volatile("1: lr.w %0, %2\n"
                   "   bne %0, %3, 2f\n"
                   "   sc.w %1, %4, %2\n"
                   "   bnez %1, 1b\n"
                   "2:"
                   : "=&r"(seen), "=&r"(fail), "+A"(*p)
                   : "r"((s64)(s32)expect), "r"(desired)
                   : "memory");
  return seen == (s64)(s32)expect;
}

// A store-conditional with no reservation fails and writes one
static u64 lonely_sc(volatile u64 *p, u64 value)
{
  u64 fail;

  __asm__ volatile("sc.d %0, %2, %1" : "=r"(fail), "+A"(*p) : "r"(value) : "memory");
  return fail;
}

// -----------------------------------------------------------------------------
// Read-modify-write on every AMO kind
// -----------------------------------------------------------------------------
static u64 rmw_round(u64 x)
{
  u64 sum = 0;

  sum += __atomic_fetch_add(&counter, x & 0xff, __ATOMIC_RELAXED);
  sum += __atomic_fetch_add(&counter_w, (u32)x, __ATOMIC_SEQ_CST);
  sum ^= __atomic_fetch_xor(&bits, x, __ATOMIC_ACQUIRE);
  sum += __atomic_fetch_and(&bits, ~(x >> 3), __ATOMIC_RELEASE);
  sum ^= __atomic_fetch_or(&bits, x << 5, __ATOMIC_ACQ_REL);
  sum += (u64)__atomic_exchange_n(&table[x & 15], sum, __ATOMIC_RELAXED);

  __asm__ volatile("amomin.d %0, %2, %1" : "=r"(table[1]), "+A"(extreme[0]) : "r"((s64)x) : "memory");
  __asm__ volatile("amomax.d %0, %2, %1" : "=r"(table[2]), "+A"(extreme[1]) : "r"((s64)x) : "memory");
  __asm__ volatile("amominu.d %0, %2, %1" : "=r"(table[3]), "+A"(extreme[2]) : "r"(x) : "memory");
  __asm__ volatile("amomaxu.d %0, %2, %1" : "=r"(table[4]), "+A"(extreme[3]) : "r"(x) : "memory");
  __asm__ volatile("amomin.w %0, %2, %1" : "=r"(table[5]), "+A"(extreme_w[0]) : "r"((s32)x) : "memory");
  __asm__ volatile("amomax.w %0, %2, %1" : "=r"(table[6]), "+A"(extreme_w[1]) : "r"((s32)x) : "memory");
  __asm__ volatile("amominu.w %0, %2, %1" : "=r"(table[7]), "+A"(extreme_w[2]) : "r"((u32)x) : "memory");
  __asm__ volatile("amomaxu.w %0, %2, %1" : "=r"(table[8]), "+A"(extreme_w[3]) : "r"((u32)x) : "memory");
  __asm__ volatile("amoxor.w %0, %2, %1" : "=r"(table[9]), "+A"(counter_w) : "r"((u32)(x >> 7)) : "memory");
  __asm__ volatile("amoand.w %0, %2, %1" : "=r"(table[10]), "+A"(counter_w) : "r"(~(u32)x) : "memory");
  __asm__ volatile("amoor.w %0, %2, %1" : "=r"(table[11]), "+A"(counter_w) : "r"((u32)x) : "memory");

  // Result discarded, so the destination is x0
  __asm__ volatile("amoadd.d zero, %1, %0" : "+A"(counter) : "r"(x) : "memory");
  return sum;
}

int main(void)
{
  u64 x = 0x9e3779b97f4a7c15ull;
  u64 total = 0;

  extreme[0] = extreme[1] = 0;
  extreme[2] = extreme[3] = 1;
  extreme_w[0] = extreme_w[1] = 0;
  extreme_w[2] = extreme_w[3] = 1;

  for (int r = 0; r < ROUNDS; r++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;

    acquire(&lock);
    total += rmw_round(x);
    release(&lock);

    u64 seen = counter;
    total += (u64)cas_d(&counter, seen, seen + 3);
    total += (u64)cas_d(&counter, seen, seen + 5);
    total += (u64)cas_w(&counter_w, counter_w, (u32)x);
    total += lonely_sc(&bits, x);
  }

  result[0] = total;
  result[1] = counter;
  result[2] = bits;
  result[3] = (u64)extreme[0] ^ (u64)extreme_w[1];
  return 0;
}
