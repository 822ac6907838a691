// =============================================================================
// sf_regs_dpi.c : register map from sf_regs.h for the testbench
// =============================================================================

// The file is compiled twice, once with SF_EDGE_BUILD, and each pass fills
// the map of its build from the header. The DPI functions live in the main
// pass and pick a build at run time.

#include <stdio.h>
#include <string.h>

#include "sf_regs.h"

#ifdef SF_EDGE_BUILD
#define BUILD(name) sfr_edge_##name
#else
#define BUILD(name) sfr_main_##name
#endif

#define SFR_WORDS   1024
#define SFR_CONSTS  128

typedef struct {
  int         mapped;
  const char *name;
  int         thread;
  int         index;
  unsigned    access;
  unsigned    bits;
  unsigned    w1c;
  unsigned    reset;
  int         dynamic;
} sfr_word_t;

typedef struct {
  const char *name;
  unsigned    value;
} sfr_const_t;

typedef struct {
  sfr_word_t  word[SFR_WORDS];
  sfr_const_t consts[SFR_CONSTS];
  int         num_consts;
  int         clashes;
} sfr_map_t;

void BUILD(fill)(sfr_map_t *map);

// =============================================================================
// Map of one build
// =============================================================================
static void BUILD(put)(sfr_map_t *map, const char *name, unsigned addr, int thread, int index,
                       unsigned access, unsigned bits, unsigned w1c, unsigned reset,
                       int dynamic)
{
  sfr_word_t *w;

  if (addr >= 4u * SFR_WORDS || (addr & 3u) || map->word[addr >> 2].mapped) {
    fprintf(stderr, "sf_regs_dpi: %s at 0x%03x clashes or is out of range\n", name, addr);
    map->clashes++;
    return;
  }
  w = &map->word[addr >> 2];
  w->mapped = 1;
  w->name = name;
  w->thread = thread;
  w->index = index;
  w->access = access;
  w->bits = bits;
  w->w1c = w1c;
  w->reset = reset;
  w->dynamic = dynamic;
}

static void BUILD(def)(sfr_map_t *map, const char *name, unsigned value)
{
  if (map->num_consts < SFR_CONSTS) {
    map->consts[map->num_consts].name = name;
    map->consts[map->num_consts].value = value;
    map->num_consts++;
  }
}

#define PUT(name, dyn)                                                                \
  BUILD(put)(map, #name, SF_##name, -1, -1, SF_##name##_ACCESS, SF_##name##_BITS,     \
             W1C_OF(SF_##name##_ACCESS, SF_##name), SF_##name##_RESET, (dyn))
#define TPUT(name, t, i, reset, dyn)                                                  \
  BUILD(put)(map, #name, SF_##name((t), (i)), (int)(t), (int)(i), SF_##name##_ACCESS, \
             SF_##name##_BITS, 0u, (reset), (dyn))
#define DEF(name) BUILD(def)(map, #name, (unsigned)(SF_##name))

// Registers of type W1C carry their own mask of clearable bits
#define W1C_OF(access, addr)                                                     \
  ((access) != SF_ACCESS_W1C ? 0u : (addr) == SF_ERROR ? SF_ERROR_W1C : SF_IRQ_STATUS_W1C)

void BUILD(fill)(sfr_map_t *map)
{
  memset(map, 0, sizeof *map);

  // Global registers, dynamic ones change with traffic
  PUT(ID,            0);
  PUT(VERSION,       0);
  PUT(MODE,          0);
  PUT(CTRL,          0);
  PUT(DRAIN_BOUND,   0);
  PUT(STATUS,        1);
  PUT(ERROR,         1);
  PUT(IRQ_STATUS,    1);
  PUT(IRQ_ENABLE,    0);
  PUT(THREAD_STATE,  1);
  PUT(APPLY,         0);
  PUT(FENCE,         0);
  PUT(FENCE_STATE,   1);
  PUT(REPLAY_THRESH, 0);
  PUT(WEIGHT,        0);
  PUT(STARVE_BOUND,  0);
  PUT(WEIGHT_LIVE,   0);
  PUT(STARVE_LIVE,   0);
  PUT(THREAD_REQ,    1);
  PUT(FREE_IREG,     1);
  PUT(FREE_FREG,     1);

  // Per-thread blocks
  for (unsigned t = 0; t < SF_NUM_THREADS; t++) {
    for (unsigned r = 0; r < SF_NUM_RES; r++) {
      TPUT(LIMIT,        t, r, SF_LIMIT_RESET(r),   0);
      TPUT(RESERVE,      t, r, SF_RESERVE_RESET(r), 0);
      TPUT(LIMIT_LIVE,   t, r, SF_LIMIT_RESET(r),   0);
      TPUT(RESERVE_LIVE, t, r, SF_RESERVE_RESET(r), 0);
      TPUT(OCC,          t, r, 0u,                  1);
    }
    for (unsigned i = 0; i < 32; i++)
      if (SF_CNT_MAPPED(i))
        TPUT(COUNTER, t, i, 0u, 1);
  }

  // Sizes, fields and codes
  DEF(NUM_THREADS);
  DEF(WIDTH);
  DEF(CKPTS);
  DEF(NUM_PORTS);
  DEF(NUM_QUEUES);
  DEF(NUM_RES);
  DEF(ROB_SEGS);
  DEF(INT_SPEC_POOL);
  DEF(FP_SPEC_POOL);
  DEF(LD_CREDITS);
  DEF(ST_CREDITS);
  DEF(FENCEABLE_PORTS);
  DEF(FENCE_PAIR);
  DEF(THREAD_STATE_MASK);
  DEF(WEIGHT_MASK);
  DEF(VERSION_EDGE);
  DEF(MODE_MASK);
  DEF(CTRL_FLUSH);
  DEF(STATUS_BUSY);
  DEF(STATUS_MODE_CHANGE);
  DEF(STATUS_FENCE_CHANGE);
  DEF(ERR_ADDR);
  DEF(ERR_READ_ONLY);
  DEF(ERR_MODE);
  DEF(ERR_BUSY);
  DEF(ERR_FENCE);
  DEF(ERR_RESERVE_LIMIT);
  DEF(ERR_RESERVE_POOL);
  DEF(ERR_FLOOR);
  DEF(ERR_LIMIT_POOL);
  DEF(ERR_RANGE);
  DEF(IRQ_DONE);
  DEF(IRQ_ERROR);
  DEF(TS_OFFLINE);
  DEF(TS_ACTIVE);
  DEF(TS_STOPPING);
  DEF(TS_PARKED);
  DEF(TS_RELEASING);
  DEF(APPLY_GO);
  DEF(STARVE_BOUND_MAX);
  DEF(STARVE_BOUND_MIN);
  DEF(LIMIT_MASK);
  DEF(RES_ROB);
  DEF(RES_IREG);
  DEF(RES_FREG);
  DEF(RES_CKPT);
  DEF(RES_LDC);
  DEF(RES_STC);
  DEF(CNT_RENAMED);
  DEF(CNT_RETIRED);
  DEF(CNT_REPLAYED);
  DEF(CNT_FALLBACK);
  DEF(CNT_FIRST_STALL);
  DEF(CNT_LAST_STALL);
  DEF(STALL_EMPTY);
  DEF(STALL_STATE);
  DEF(MODE_RESET);
  DEF(WEIGHT_RESET);
  DEF(STARVE_BOUND_RESET);
  DEF(WEIGHT_BITS);
  DEF(THREAD_STATE_BITS);
}

#undef PUT
#undef TPUT
#undef W1C_OF
#undef DEF

// =============================================================================
// DPI functions, main pass only
// =============================================================================
#ifndef SF_EDGE_BUILD

void sfr_edge_fill(sfr_map_t *map);

static sfr_map_t sfr_map;
static int       sfr_ready;
static int       sfr_misses;

// Returns the number of clashing addresses in the header, zero when sound
int sfr_select(int edge)
{
  if (edge) sfr_edge_fill(&sfr_map);
  else sfr_main_fill(&sfr_map);
  sfr_ready = 1;
  sfr_misses = 0;
  return sfr_map.clashes;
}

static const sfr_word_t *word_at(int addr)
{
  if (!sfr_ready || addr < 0 || addr >= 4 * SFR_WORDS || (addr & 3)) return NULL;
  return sfr_map.word[addr >> 2].mapped ? &sfr_map.word[addr >> 2] : NULL;
}

// Named constant of the header, counted as a miss when the name is unknown
int sfr_const(const char *name)
{
  for (int i = 0; i < sfr_map.num_consts; i++)
    if (!strcmp(sfr_map.consts[i].name, name)) return (int)sfr_map.consts[i].value;
  fprintf(stderr, "sf_regs_dpi: no constant %s\n", name);
  sfr_misses++;
  return 0;
}

// Address of a global register, or of word i of a per-thread register of t
int sfr_addr(const char *name, int thread, int index)
{
  for (int k = 0; k < SFR_WORDS; k++) {
    const sfr_word_t *w = &sfr_map.word[k];
    if (w->mapped && !strcmp(w->name, name) && w->thread == thread && w->index == index)
      return 4 * k;
  }
  fprintf(stderr, "sf_regs_dpi: no register %s thread %d index %d\n", name, thread, index);
  sfr_misses++;
  return -1;
}

// Address of a per-thread word by the header's formula, mapped or not
int sfr_thread_addr(const char *block, int thread, int index)
{
  unsigned t = (unsigned)thread;
  unsigned i = (unsigned)index;
  if (!strcmp(block, "LIMIT")) return (int)SF_LIMIT(t, i);
  if (!strcmp(block, "RESERVE")) return (int)SF_RESERVE(t, i);
  if (!strcmp(block, "LIMIT_LIVE")) return (int)SF_LIMIT_LIVE(t, i);
  if (!strcmp(block, "RESERVE_LIVE")) return (int)SF_RESERVE_LIVE(t, i);
  if (!strcmp(block, "OCC")) return (int)SF_OCC(t, i);
  if (!strcmp(block, "COUNTER")) return (int)SF_COUNTER(t, i);
  fprintf(stderr, "sf_regs_dpi: no block %s\n", block);
  sfr_misses++;
  return -1;
}

int sfr_misses_count(void) { return sfr_misses; }

// Field positions of the per-thread fields of global registers
int sfr_thread_state_shift(int thread) { return (int)SF_THREAD_STATE_SHIFT((unsigned)thread); }
int sfr_weight_shift(int thread)       { return (int)SF_WEIGHT_SHIFT((unsigned)thread); }

int sfr_mapped(int addr)   { return word_at(addr) != NULL; }

int sfr_access(int addr)   { const sfr_word_t *w = word_at(addr); return w ? (int)w->access : -1; }
int sfr_bits(int addr)     { const sfr_word_t *w = word_at(addr); return w ? (int)w->bits : 0; }
int sfr_w1c(int addr)      { const sfr_word_t *w = word_at(addr); return w ? (int)w->w1c : 0; }
int sfr_reset(int addr)    { const sfr_word_t *w = word_at(addr); return w ? (int)w->reset : 0; }
int sfr_dynamic(int addr)  { const sfr_word_t *w = word_at(addr); return w ? w->dynamic : 0; }
int sfr_thread(int addr)   { const sfr_word_t *w = word_at(addr); return w ? w->thread : -1; }
int sfr_index(int addr)    { const sfr_word_t *w = word_at(addr); return w ? w->index : -1; }

const char *sfr_name(int addr)
{
  const sfr_word_t *w = word_at(addr);
  return w ? w->name : "unmapped";
}

int sfr_pool(int res)      { return res >= 0 && res < 16 ? sfr_reset(sfr_addr("LIMIT", 0, res)) : 0; }
int sfr_floor(int res)     { return res >= 0 && res < 16 ? sfr_reset(sfr_addr("RESERVE", 0, res)) : 0; }

#endif
