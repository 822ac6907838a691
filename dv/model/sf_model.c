// =============================================================================
// sf_model.c : reference model of rename, retire and recovery per thread
// =============================================================================

#include "sf_model.h"

#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// =============================================================================
// State
// =============================================================================
typedef struct {
  int      pending;
  uint32_t branch_seq;
  long     kill_cycle;
} expect_kill_t;

typedef struct {
  trace_rec_t  *trace;
  int           count;
  uint8_t      *exc_plan;
  int          *exc_cause;

  // front end
  int           fetch_idx;
  int           wrong_mode;
  int           wrong_left;
  uint32_t      fe_seq;
  sent_t        ahead[SFM_MAX_WIDTH];
  int           ahead_count;
  uint8_t       bht[1024];
  uint64_t      btb[256];

  // retire side
  uint32_t      rt_seq;
  int           rt_idx;
  uint32_t      fflags;
  int           cmap[64];
  int           done;

  sent_t        sent[SFM_SEQ_SPACE];
  expect_kill_t expect[8];

  long          stat_retired;
  long          stat_mispredicts;
  long          stat_mispredicts_ckpt;
  long          stat_mispredicts_walk;
  long          stat_traps;
  long          stat_refetches;
  long          stat_cancels;
  long          stat_wrong_ops;
  long          stat_moves_elim;
  long          stat_moves_ckpt;
  long          stat_zero_idioms;
  long          stat_fallbacks;
  long          stat_killed_issued;
  long          stat_killed_branches;
} thread_t;

static struct {
  int        threads;
  int        width;
  int        seq_w;
  uint32_t   seq_mask;
  int        pregs[2];
  int        move_elim;
  int        edge;
  uint64_t   rng;
  long       errors;
  long       cycle;

  // knobs, in parts per thousand
  int        mispredict_rate;
  int        exception_rate;
  int        thread_exc_rate[SFM_MAX_THREADS];  // -1 for exception_rate
  int        refetch_rate;
  int        oracle;
  int        oracle_of[SFM_MAX_THREADS];
  int        wrong_min;                  // ops fed down a wrong path
  int        wrong_max;

  thread_t   thread[SFM_MAX_THREADS];
  uint64_t   prf[2][SFM_MAX_PREGS];
  int        owner[2][SFM_MAX_PREGS];    // tid * SEQ_SPACE + seq, or -1
  record_t   rec[SFM_RECORDS];
  int        next_rec;
  uint32_t   port_classes[SFM_MAX_PORTS];

  // load and store slots: granted to the engine and not yet filled, filled
  long       credit[2];
  long       filled[2];
  long       grants[2];
  long       credit_total[2];

  // branch numbers for the fallback count
  long long  next_branch_uid;
} m;

// =============================================================================
// Helpers
// =============================================================================
static void error(const char *fmt, ...)
{
  va_list ap;
  m.errors++;
  printf("ERROR [model] cycle %ld: ", m.cycle);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

static uint64_t rnd(void)
{
  m.rng ^= m.rng << 13;
  m.rng ^= m.rng >> 7;
  m.rng ^= m.rng << 17;
  return m.rng;
}

static int chance(int permille)
{
  return (int)(rnd() % 1000) < permille;
}

static uint32_t seq_add(uint32_t a, int b)
{
  return (uint32_t)((int64_t)a + b) & m.seq_mask;
}

// a is older than b
static int seq_older(uint32_t a, uint32_t b)
{
  return (((a - b) & m.seq_mask) >> (m.seq_w - 1)) & 1u;
}

static int seq_at_or_after(uint32_t a, uint32_t b)
{
  return !seq_older(a, b);
}

// ops sent and not yet retired: rt_seq .. fe_seq-1
static int seq_in_flight(thread_t *t, uint32_t s)
{
  return seq_at_or_after(s, t->rt_seq) && seq_older(s, t->fe_seq);
}

static int areg_bits(const rv_reg_t *r)
{
  return (r->valid << 6) | (r->fp << 5) | (r->idx & 31);
}

static int uop_is_move(const rv_inst_t *i)
{
  if (!m.move_elim || !i->rd.valid) return 0;
  if (i->cls == OC_ALU && i->func == F_ADD && i->use_imm && i->imm == 0 &&
      i->rs[0].valid && !i->rs[0].fp && i->rs[0].idx != 0 && !i->rd.fp)
    return 1;
  if (i->cls == OC_FPU && i->func == F_FSGNJ_D && i->rs[0].valid && i->rs[1].valid &&
      i->rs[0].idx == i->rs[1].idx && i->rd.fp)
    return 1;
  return 0;
}

static int uop_is_zero_idiom(const rv_inst_t *i)
{
  int same = i->rs[0].valid && i->rs[1].valid && !i->use_imm && !i->rs[0].fp &&
             !i->rs[1].fp && i->rs[0].idx == i->rs[1].idx;
  if (i->cls != OC_ALU || !i->rd.valid || i->rd.fp) return 0;
  if (same && (i->func == F_XOR || i->func == F_SUB)) return 1;
  if (i->func == F_ADD && i->use_imm && i->imm == 0 && (!i->rs[0].valid || i->rs[0].idx == 0))
    return 1;
  return 0;
}

// =============================================================================
// Set-up
// =============================================================================
int sfm_init(int threads, int width, int seq_w, int int_pregs, int fp_pregs,
             int move_elim, int edge, int seed)
{
  for (int t = 0; t < SFM_MAX_THREADS; t++) {
    free(m.thread[t].trace);
    free(m.thread[t].exc_plan);
    free(m.thread[t].exc_cause);
  }
  memset(&m, 0, sizeof m);
  if (threads > SFM_MAX_THREADS || width > SFM_MAX_WIDTH || seq_w > 10 ||
      int_pregs > SFM_MAX_PREGS || fp_pregs > SFM_MAX_PREGS)
    return -1;
  m.threads = threads;
  m.width = width;
  m.seq_w = seq_w;
  m.seq_mask = (1u << seq_w) - 1;
  m.pregs[0] = int_pregs;
  m.pregs[1] = fp_pregs;
  m.move_elim = move_elim;
  m.edge = edge;
  m.rng = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed * 0x100000001b3ull);
  if (!m.rng) m.rng = 1;
  m.wrong_min = 1;
  m.wrong_max = 16;
  return 0;
}

void sfm_set_knobs(int mispredict_rate, int exception_rate, int refetch_rate)
{
  m.mispredict_rate = mispredict_rate;
  m.exception_rate = exception_rate;
  m.refetch_rate = refetch_rate;
  for (int u = 0; u < SFM_MAX_THREADS; u++) m.thread_exc_rate[u] = -1;
}

// Exception rate of one thread in place of the common one
void sfm_set_thread_exc(int tid, int exception_rate)
{
  if (tid >= 0 && tid < SFM_MAX_THREADS) m.thread_exc_rate[tid] = exception_rate;
}

// One thread follows its trace with no mispredict
void sfm_set_oracle_thread(int tid, int oracle)
{
  if (tid >= 0 && tid < SFM_MAX_THREADS) m.oracle_of[tid] = oracle;
}

// Length of each wrong path, drawn evenly from the range
void sfm_set_wrong_path(int shortest, int longest)
{
  if (shortest < 1) shortest = 1;
  if (longest < shortest) longest = shortest;
  m.wrong_min = shortest;
  m.wrong_max = longest;
}

// Front end follows the trace with no mispredict at all
void sfm_set_oracle(int oracle)
{
  m.oracle = oracle;
}

void sfm_set_port_classes(int port, int classes)
{
  if (port >= 0 && port < SFM_MAX_PORTS)
    m.port_classes[port] = (uint32_t)classes;
}

static int parse_hex(const char *s, uint64_t *v)
{
  char *end;
  if (!strcmp(s, "-")) return 0;
  *v = strtoull(s, &end, 16);
  return *end == 0;
}

int sfm_load_trace(int tid, const char *path)
{
  thread_t *t = &m.thread[tid];
  FILE *f = fopen(path, "r");
  char line[256];
  int cap = 1024;

  if (!f) {
    error("cannot open trace %s", path);
    return -1;
  }
  t->trace = malloc(sizeof(trace_rec_t) * (size_t)cap);
  t->count = 0;
  while (fgets(line, sizeof line, f)) {
    char pc[32], raw[32], dst[8], val[32], addr[32], sdata[32], flags[8];
    trace_rec_t *r;
    uint64_t v = 0;

    if (sscanf(line, "%31s %31s %7s %31s %31s %31s %7s", pc, raw, dst, val, addr, sdata, flags) != 7) {
      error("unparsed trace line %d in %s", t->count + 1, path);
      fclose(f);
      return -1;
    }
    if (t->count == cap) {
      cap *= 2;
      t->trace = realloc(t->trace, sizeof(trace_rec_t) * (size_t)cap);
    }
    r = &t->trace[t->count];
    memset(r, 0, sizeof *r);
    parse_hex(pc, &r->pc);
    parse_hex(raw, &v);
    r->raw = (uint32_t)v;
    if (strcmp(dst, "-")) {
      r->has_dst = 1;
      r->dst_fp = (dst[0] == 'f');
      r->dst_idx = atoi(dst + 1);
      parse_hex(val, &r->value);
    }
    r->has_addr = parse_hex(addr, &r->addr);
    r->has_sdata = parse_hex(sdata, &r->sdata);
    parse_hex(flags, &v);
    r->fflags = (uint32_t)v;
    if (rv_decode(r->raw, &r->inst)) {
      error("trace line %d of %s: undecodable word %08x", t->count + 1, path, r->raw);
      fclose(f);
      return -1;
    }
    t->count++;
  }
  fclose(f);
  t->exc_plan = calloc((size_t)t->count, 1);
  t->exc_cause = calloc((size_t)t->count, sizeof(int));
  return t->count;
}

static void restart_thread(thread_t *t)
{
  t->fetch_idx = 0;
  t->wrong_mode = 0;
  t->fe_seq = 0;
  t->ahead_count = 0;
  t->rt_seq = 0;
  t->rt_idx = 0;
  t->fflags = 0;
  t->done = 0;
  t->stat_retired = 0;
  memset(t->cmap, 0, sizeof t->cmap);
  memset(t->sent, 0, sizeof t->sent);
  memset(t->expect, 0, sizeof t->expect);
  memset(t->bht, 1, sizeof t->bht);
}

// Called after every reset of the engine: the program starts again
void sfm_reset(void)
{
  for (int tid = 0; tid < m.threads; tid++) {
    restart_thread(&m.thread[tid]);
    m.thread[tid].stat_fallbacks = 0;
    m.thread[tid].stat_killed_issued = 0;
    m.thread[tid].stat_killed_branches = 0;
  }
  memset(m.prf, 0, sizeof m.prf);
  memset(m.owner, 0xff, sizeof m.owner);
  memset(m.credit, 0, sizeof m.credit);
  memset(m.filled, 0, sizeof m.filled);
  memset(m.grants, 0, sizeof m.grants);
  memset(m.credit_total, 0, sizeof m.credit_total);
  memset(m.rec, 0, sizeof m.rec);
}

// The thread comes online again: numbering from zero, every register zero,
// its program from the first op. Registers it held are the engine's again.
void sfm_restart_thread(int tid)
{
  if (tid < 0 || tid >= m.threads) {
    error("restart of thread %d, which does not exist", tid);
    return;
  }
  restart_thread(&m.thread[tid]);
  for (int fp = 0; fp < 2; fp++)
    for (int p = 0; p < m.pregs[fp]; p++)
      if (m.owner[fp][p] >= 0 && m.owner[fp][p] / SFM_SEQ_SPACE == tid) m.owner[fp][p] = -1;
}

void sfm_set_cycle(long long cycle)
{
  m.cycle = (long)cycle;
}

// =============================================================================
// Front end
// =============================================================================
static uint32_t enc_r(int f7, int rs2, int rs1, int f3, int rd, int opc)
{
  return (uint32_t)((f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc);
}

static uint32_t enc_i(int imm, int rs1, int f3, int rd, int opc)
{
  return (uint32_t)(((imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc);
}

static uint32_t enc_s(int imm, int rs2, int rs1, int f3, int opc)
{
  return (uint32_t)((((imm >> 5) & 0x7f) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
                    ((imm & 0x1f) << 7) | opc);
}

// Random op for a wrong path; it is never retired.
static uint32_t wrong_path_word(void)
{
  int rd = 1 + (int)(rnd() % 31);
  int rs1 = (int)(rnd() % 32);
  int rs2 = (int)(rnd() % 32);
  int imm = (int)(rnd() % 256) * 8 - 1024;

  switch (rnd() % 12) {
  case 0:  return enc_r(0x00, rs2, rs1, 0, rd, 0x33);
  case 1:  return enc_i(imm, rs1, 0, rd, 0x13);
  case 2:  return enc_r(0x00, rs2, rs1, 4, rd, 0x33);
  case 3:  return enc_r(0x20, rs2, rs1, 0, rd, 0x33);
  case 4:  return enc_r(0x01, rs2, rs1, 0, rd, 0x33);
  case 5:  return enc_r(0x01, rs2, rs1, 4, rd, 0x33);
  case 6:  return enc_i(imm, rs1, 3, rd, 0x03);
  case 7:  return enc_s(imm, rs2, rs1, 3, 0x23);
  case 8:  return enc_r(0x01, rs2, rs1, 7, rd, 0x53);
  case 9:  return enc_i(imm, rs1, 3, rd, 0x07);
  case 10: return enc_s(8, rs2, rs1, 0, 0x63);
  default: return enc_r(0x0d, rs2, rs1, 7, rd, 0x53);
  }
}

// Simple predictor: two-bit counters for branches, last target for JALR
static int predict_wrong(thread_t *t, const trace_rec_t *r, uint64_t next_pc)
{
  const rv_inst_t *i = &r->inst;
  if (i->op == RV_JAL) return 0;
  if (i->op == RV_JALR) {
    int slot = (int)((r->pc >> 1) & 255);
    int wrong = t->btb[slot] != next_pc;
    t->btb[slot] = next_pc;
    return wrong;
  }
  if (i->cls != OC_BRANCH) return 0;

  int slot = (int)((r->pc >> 1) & 1023);
  int taken = next_pc != r->pc + (uint64_t)i->len;
  int predict = t->bht[slot] >= 2;
  if (taken && t->bht[slot] < 3) t->bht[slot]++;
  if (!taken && t->bht[slot] > 0) t->bht[slot]--;
  return predict != taken;
}

static void make_op(thread_t *t, int tid, sent_t *op)
{
  memset(op, 0, sizeof *op);
  op->valid = 1;
  op->exc_cause = -1;
  op->exc_reported_cause = -1;

  if (t->wrong_mode) {
    op->trace_idx = -1;
    op->resume_idx = t->fetch_idx;
    rv_decode(wrong_path_word(), &op->inst);
    op->pc = 0x7000000 + (rnd() & 0xffc);
    op->br_tag = (uint8_t)(0x80 | (rnd() & 0x7f));
    t->wrong_left--;
    t->stat_wrong_ops++;
    return;
  }

  const trace_rec_t *r = &t->trace[t->fetch_idx];
  op->trace_idx = t->fetch_idx;
  op->resume_idx = t->fetch_idx;
  op->inst = r->inst;
  op->pc = r->pc;
  op->br_tag = (uint8_t)(t->fetch_idx & 0xff);
  t->fetch_idx++;

  // Mispredict where the predictor is wrong, and plant more on the seed
  if (!m.oracle && !m.oracle_of[tid] && t->fetch_idx < t->count &&
      (r->inst.op == RV_JALR || (r->inst.cls == OC_BRANCH && r->inst.op != RV_JAL))) {
    uint64_t next_pc = t->trace[t->fetch_idx].pc;
    int wrong = predict_wrong(t, r, next_pc);
    if (wrong || chance(m.mispredict_rate)) {
      op->wrong_follow = 1;
      t->wrong_mode = 1;
      t->wrong_left = m.wrong_min + (int)(rnd() % (uint64_t)(m.wrong_max - m.wrong_min + 1));
    } else if (chance(m.mispredict_rate / 4)) {
      op->planted_mispredict = 1;
    }
  }
  (void)tid;
}

static void fill_ahead(thread_t *t, int tid)
{
  while (t->ahead_count < m.width) {
    if (t->wrong_mode && t->wrong_left <= 0) break;
    if (!t->wrong_mode && t->fetch_idx >= t->count) break;
    make_op(t, tid, &t->ahead[t->ahead_count++]);
  }
}

// Ops ready for the lanes of a thread, up to the width
int sfm_fe_avail(int tid)
{
  thread_t *t = &m.thread[tid];
  if (!t->trace) return 0;
  fill_ahead(t, tid);
  return t->ahead_count;
}

void sfm_fe_uop(int tid, int lane, int *cls, int *func, int *src1, int *src2, int *src3,
                int *dst, int *use_imm, int *imm, int *br_tag)
{
  thread_t *t = &m.thread[tid];
  const rv_inst_t *i = &t->ahead[lane].inst;
  *cls = i->cls;
  *func = i->func;
  *src1 = areg_bits(&i->rs[0]);
  *src2 = areg_bits(&i->rs[1]);
  *src3 = areg_bits(&i->rs[2]);
  *dst = areg_bits(&i->rd);
  *use_imm = i->use_imm;
  *imm = (int)(int32_t)i->imm;
  *br_tag = t->ahead[lane].br_tag;
}

// Ops the engine took from the thread and has neither retired nor killed
int sfm_in_flight(int tid)
{
  thread_t *t = &m.thread[tid];
  return (int)((t->fe_seq - t->rt_seq) & m.seq_mask);
}

// A serializing op (system or atomic) is in flight and holds the thread
int sfm_serial_in_flight(int tid)
{
  thread_t *t = &m.thread[tid];
  for (uint32_t s = t->rt_seq; s != t->fe_seq; s = seq_add(s, 1))
    if (t->sent[s].inst.cls == OC_SYS || t->sent[s].inst.cls == OC_AMO) return 1;
  return 0;
}

// Committed-path ops of the thread that the front end has not yet fetched
int sfm_fe_remaining(int tid)
{
  thread_t *t = &m.thread[tid];
  if (!t->trace) return 0;
  return t->count - t->fetch_idx;
}

// The engine took the first count lanes
void sfm_fe_accept(int tid, int count)
{
  thread_t *t = &m.thread[tid];
  for (int k = 0; k < count; k++) {
    sent_t *slot = &t->sent[t->fe_seq];
    if (slot->valid && seq_in_flight(t, t->fe_seq))
      error("thread %d: sequence %u reused while in flight", tid, t->fe_seq);
    *slot = t->ahead[k];
    if (slot->inst.cls == OC_BRANCH && slot->inst.op != RV_JAL)
      slot->branch_uid = ++m.next_branch_uid;
    t->fe_seq = seq_add(t->fe_seq, 1);
  }
  memmove(&t->ahead[0], &t->ahead[count], sizeof(sent_t) * (size_t)(t->ahead_count - count));
  t->ahead_count -= count;
}

// =============================================================================
// Kill and trap
// =============================================================================
static int ctl_trap(int tid, int kind, int cause, uint32_t s, int brtag);
static int ctl_kill(int tid, uint32_t k);
static int ctl_releasing(int tid, int fp, int preg);

static void release_owned(int tid, uint32_t from)
{
  for (int fp = 0; fp < 2; fp++)
    for (int p = 0; p < m.pregs[fp]; p++) {
      int o = m.owner[fp][p];
      if (o >= 0 && o / SFM_SEQ_SPACE == tid &&
          seq_at_or_after((uint32_t)(o % SFM_SEQ_SPACE), from))
        m.owner[fp][p] = -1;
    }
}

// A kill of the thread at sequence k; trap is set when a trap report came
// with it in the same cycle.
void sfm_kill(int tid, int kseq, int trap)
{
  thread_t *t = &m.thread[tid];
  uint32_t k = (uint32_t)kseq & m.seq_mask;
  int explained = trap;
  int exact = 0;

  if (tid >= m.threads) {
    error("kill of thread %d, which does not exist", tid);
    return;
  }
  if (seq_older(k, t->rt_seq) || seq_older(t->fe_seq, k)) {
    error("thread %d: kill at %u outside the ops in flight (%u..%u)", tid, k, t->rt_seq,
          seq_add(t->fe_seq, -1));
    return;
  }

  // Mispredicted branches resolve into a kill two cycles later
  for (int e = 0; e < 8; e++) {
    expect_kill_t *x = &t->expect[e];
    if (!x->pending) continue;
    uint32_t point = seq_add(x->branch_seq, 1);
    if (point == k && m.cycle == x->kill_cycle) {
      x->pending = 0;
      explained = 1;
      exact = 1;
    } else if (seq_older(k, point) || k == point) {
      if (point == k && m.cycle != x->kill_cycle)
        error("thread %d: mispredict kill at %u in cycle %ld, expected cycle %ld", tid, k,
              m.cycle, x->kill_cycle);
      x->pending = 0;
      explained = 1;
    }
  }

  // A refetch kills at its op without a trap report
  if (!explained && seq_in_flight(t, k) && t->sent[k].excepted &&
      t->sent[k].exc_reported_cause == CAUSE_REFETCH && k == t->rt_seq) {
    explained = 1;
    t->stat_refetches++;
    if (t->sent[k].trace_idx >= 0) t->exc_plan[t->sent[k].trace_idx] = EXC_NONE;
  }
  // A stop flush at the next op to retire also covers the younger
  // mispredicts still pending, so it is the stop's own kill
  if (!explained || (!trap && !exact)) explained |= ctl_kill(tid, k);
  if (!explained)
    error("thread %d: kill at %u with no mispredict, exception or refetch to explain it", tid, k);

  // Front end restarts on the committed path at the kill point
  if (k != t->fe_seq) t->fetch_idx = t->sent[k].resume_idx;
  else if (t->ahead_count) t->fetch_idx = t->ahead[0].resume_idx;
  t->wrong_mode = 0;
  t->ahead_count = 0;
  for (uint32_t s = k; s != t->fe_seq; s = seq_add(s, 1)) {
    sent_t *op = &t->sent[s];

    // Killed ops that the ports showed renamed, and branches whose
    // checkpoint no packet showed
    if (op->valid && op->issues[0] + op->issues[1] > 0) t->stat_killed_issued++;
    if (op->valid && op->branch_uid && !op->ckpt_counted) t->stat_killed_branches++;
    op->valid = 0;
  }
  t->fe_seq = k;
  release_owned(tid, k);
}

void sfm_trap(int tid, int kind, int cause, int tseq, int brtag, int kill_same_cycle, int kseq)
{
  thread_t *t = &m.thread[tid];
  uint32_t s = (uint32_t)tseq & m.seq_mask;

  if (!kill_same_cycle || (uint32_t)kseq != s)
    error("thread %d: trap report at %u without a kill at the same point", tid, s);
  if (kind != 0 && ctl_trap(tid, kind, cause, s, brtag)) return;
  if (kind != 0) {
    error("thread %d: trap of kind %d, none was requested", tid, kind);
    return;
  }
  if (!seq_in_flight(t, s) || !t->sent[s].excepted) {
    error("thread %d: exception trap names %u, which reported no exception", tid, s);
    return;
  }
  if (s != t->rt_seq)
    error("thread %d: exception trap at %u while %u is the oldest op", tid, s, t->rt_seq);
  if (cause != t->sent[s].exc_reported_cause)
    error("thread %d: trap cause %d, expected %d", tid, cause, t->sent[s].exc_reported_cause);
  if (brtag != t->sent[s].br_tag)
    error("thread %d: trap br_tag %02x, expected %02x", tid, brtag, t->sent[s].br_tag);
  if (t->sent[s].trace_idx >= 0) t->exc_plan[t->sent[s].trace_idx] = EXC_NONE;
  t->stat_traps++;
}

// Deadline check for mispredict kills, once per cycle
void sfm_end_cycle(void)
{
  for (int tid = 0; tid < m.threads; tid++) {
    thread_t *t = &m.thread[tid];
    for (int e = 0; e < 8; e++)
      if (t->expect[e].pending && m.cycle >= t->expect[e].kill_cycle) {
        error("thread %d: no kill for the mispredicted branch %u by cycle %ld", tid,
              t->expect[e].branch_seq, t->expect[e].kill_cycle);
        t->expect[e].pending = 0;
      }
  }
}

// =============================================================================
// Issue and execution
// =============================================================================
// Atomics issue as class OC_AMO on load port 0. The main build splits every
// atomic, so even a load-reserved, which has no second source, sends an
// empty data half on the STD port.
static int atomic_has_data_half(const rv_inst_t *i)
{
  return rv_is_atomic(i) && !m.edge;
}

static int atomic_class_ok(const rv_inst_t *i, int cls, int *part)
{
  if (cls == OC_STD && atomic_has_data_half(i)) {
    *part = PART_DATA;
    return 1;
  }
  return cls == OC_AMO;
}

static int op_parts(const rv_inst_t *i)
{
  if (rv_is_atomic(i)) return atomic_has_data_half(i) ? 2 : 1;
  return (rv_is_store(i) && !m.edge) ? 2 : 1;
}

static int expected_class_ok(const rv_inst_t *i, int cls, int *part)
{
  *part = PART_MAIN;
  if (rv_is_atomic(i)) return atomic_class_ok(i, cls, part);
  if (i->cls != OC_STORE) return cls == i->cls;
  if (m.edge) return cls == OC_STORE;
  if (cls == OC_STD) *part = PART_DATA;
  return cls == OC_STA || cls == OC_STD;
}

static int plan_exception(thread_t *t, sent_t *op, int part)
{
  int idx = op->trace_idx;
  int rate = m.thread_exc_rate[t - m.thread];
  if (rate < 0) rate = m.exception_rate;
  if (idx < 0 || part == PART_DATA || op->inst.cls == OC_BRANCH || op->inst.cls == OC_SYS)
    return -1;
  if (t->exc_plan[idx] == EXC_UNDECIDED) {
    if (chance(rate)) {
      t->exc_plan[idx] = EXC_PLANTED;
      t->exc_cause[idx] = rv_is_load(&op->inst) ? 13 : rv_is_store(&op->inst) ? 15 : 2;
    } else if (chance(m.refetch_rate)) {
      t->exc_plan[idx] = EXC_PLANTED;
      t->exc_cause[idx] = CAUSE_REFETCH;
    } else {
      t->exc_plan[idx] = EXC_NONE;
    }
  }
  return t->exc_plan[idx] == EXC_PLANTED ? t->exc_cause[idx] : -1;
}

static uint64_t read_src(int k, int valid, int fp, int preg, const sent_t *op, int tid,
                         uint32_t seq, int needed)
{
  const rv_reg_t *r = &op->inst.rs[k];
  if (!needed) {
    if (valid)
      error("thread %d seq %u: packet source %d valid, the op has none there", tid, seq, k + 1);
    return 0;
  }
  if (!valid) {
    error("thread %d seq %u: packet source %d missing", tid, seq, k + 1);
    return 0;
  }
  if (fp != r->fp) {
    error("thread %d seq %u: packet source %d in the wrong register file", tid, seq, k + 1);
    return 0;
  }
  if (preg >= m.pregs[fp]) {
    error("thread %d seq %u: source %d tag %d out of range", tid, seq, k + 1, preg);
    return 0;
  }
  return m.prf[fp][preg];
}

// Returns a record number, or -1 when the packet is in error
int sfm_issue(int port, int tid, int seq, int cls, int func,
              int s1v, int s1fp, int s1p, int s2v, int s2fp, int s2p,
              int s3v, int s3fp, int s3p, int dv, int dfp, int dp)
{
  thread_t *t;
  sent_t *op;
  int part;
  uint32_t s = (uint32_t)seq & m.seq_mask;

  if (tid >= m.threads || !m.thread[tid].trace) {
    error("port %d: packet for thread %d, which is not running", port, tid);
    return -1;
  }
  t = &m.thread[tid];
  op = &t->sent[s];
  if (!seq_in_flight(t, s) || !op->valid) {
    error("port %d: packet thread %d seq %u, which is not in flight", port, tid, s);
    return -1;
  }
  if (!((m.port_classes[port] >> cls) & 1u) && !(cls == OC_STORE && m.edge &&
      ((m.port_classes[port] >> OC_STA) & 1u))) {
    error("port %d: class %d may not issue here", port, cls);
    return -1;
  }
  if (!expected_class_ok(&op->inst, cls, &part) || func != op->inst.func) {
    error("port %d: thread %d seq %u class %d func %d, the op is %s (class %d func %d)", port,
          tid, s, cls, func, rv_name(op->inst.op), op->inst.cls, op->inst.func);
    return -1;
  }

  if (uop_is_zero_idiom(&op->inst))
    error("port %d: thread %d seq %u is a zero idiom, which completes at dispatch", port, tid, s);

  // Operands from the register file model at the packet tags
  int split = op_parts(&op->inst) == 2;
  int need1 = op->inst.rs[0].valid && part != PART_DATA;
  int need2 = op->inst.rs[1].valid && !(split && part == PART_MAIN);
  int need3 = op->inst.rs[2].valid;
  uint64_t src[3];
  src[0] = read_src(0, s1v, s1fp, s1p, op, tid, s, need1);
  src[1] = read_src(1, s2v, s2fp, s2p, op, tid, s, need2);
  src[2] = read_src(2, s3v, s3fp, s3p, op, tid, s, need3);

  // Destination must be a register no one else holds
  int writes = op->inst.rd.valid && part == PART_MAIN;
  if (writes != dv || (dv && dfp != op->inst.rd.fp)) {
    error("thread %d seq %u: packet destination valid %d fp %d, the op %s has valid %d fp %d",
          tid, s, dv, dfp, rv_name(op->inst.op), writes, op->inst.rd.fp);
    dv = 0;
  }
  if (dv) {
    int key = tid * SFM_SEQ_SPACE + (int)s;
    if (dp == 0 || dp >= m.pregs[dfp]) {
      error("thread %d seq %u: destination tag %d is not writable", tid, s, dp);
      dv = 0;
    } else {
      for (int o = 0; o < m.threads; o++)
        for (int a = 0; a < 64; a++)
          if (m.thread[o].cmap[a] == dp && (a >= 32) == dfp && !ctl_releasing(o, dfp, dp))
            error("thread %d seq %u: destination %c%d is committed to thread %d %c%d", tid, s,
                  dfp ? 'f' : 'p', dp, o, a >= 32 ? 'f' : 'x', a & 31);
      if (m.owner[dfp][dp] >= 0 && m.owner[dfp][dp] != key)
        error("thread %d seq %u: destination %c%d already held by thread %d seq %d", tid, s,
              dfp ? 'f' : 'p', dp, m.owner[dfp][dp] / SFM_SEQ_SPACE,
              m.owner[dfp][dp] % SFM_SEQ_SPACE);
      if (op->dst_seen && op->dst_tag != dp)
        error("thread %d seq %u: reissued with destination %d, first issue had %d", tid, s, dp,
              op->dst_tag);
      m.owner[dfp][dp] = key;
      op->dst_seen = 1;
      op->dst_tag = dp;
    }
  }

  // Execute
  uint64_t load_data = 0;
  rv_result_t res;
  if (rv_is_load(&op->inst)) {
    uint64_t addr = src[0] + (uint64_t)op->inst.imm;
    const trace_rec_t *r = op->trace_idx >= 0 ? &t->trace[op->trace_idx] : NULL;
    load_data = (r && r->has_addr && r->addr == addr) ? r->value
                                                      : (addr * 0x9e3779b97f4a7c15ull) ^ 0x5a5a;
  }
  rv_execute(&op->inst, op->pc, src, load_data, &res);

  if ((rv_is_load(&op->inst) || rv_is_store(&op->inst)) && part == PART_MAIN) {
    op->addr_seen = 1;
    op->addr = res.addr;
  }
  if (rv_is_store(&op->inst) && (part == PART_DATA || m.edge)) {
    op->sdata_seen = 1;
    op->sdata = res.store_data;
  }
  op->issues[part]++;
  op->issued_at[part] = m.cycle;

  // Record
  int id = m.next_rec;
  m.next_rec = (m.next_rec + 1) % SFM_RECORDS;
  record_t *rc = &m.rec[id];
  memset(rc, 0, sizeof *rc);
  rc->used = 1;
  rc->tid = tid;
  rc->seq = s;
  rc->part = part;
  rc->port = port;
  rc->cls = cls;
  rc->dst_valid = dv;
  rc->dst_fp = dfp;
  rc->dst_preg = dp;
  rc->value = res.value;
  rc->fflags = res.fflags;
  rc->exc_cause = plan_exception(t, op, part);
  rc->latency = 0;
  rc->replay = op->issues[part] > 1;

  if (op->inst.cls == OC_DIV) {
    // Radix-4 early out: two quotient bits per cycle past the set-up
    uint64_t a = src[0];
    uint64_t b = src[1];
    int words = op->inst.op >= RV_DIVW;
    if (words) { a = (uint32_t)a; b = (uint32_t)b; }
    if ((int64_t)a < 0 && !words) a = -a;
    if ((int64_t)b < 0 && !words) b = -b;
    int abits = a ? 64 - __builtin_clzll(a) : 0;
    int bbits = b ? 64 - __builtin_clzll(b) : 0;
    int qbits = abits - bbits + 1;
    if (qbits < 0 || !b) qbits = 0;
    rc->latency = 6 + (qbits + 1) / 2;
    if (rc->latency > 36) rc->latency = 36;
  } else if (op->inst.cls == OC_FDIV) {
    uint64_t mant = src[1] & 0x000fffffffffffffull;
    rc->latency = (op->inst.op == RV_FSQRT) ? 30 : (mant == 0 ? 8 : 28);
  }

  if (op->inst.cls == OC_BRANCH) {
    rc->next_pc = res.next_pc;
    rc->mispredict = op->wrong_follow || op->planted_mispredict;
  }
  return id;
}

// Resolution of a branch packet that was not dropped. Its operands must
// have been right, so its target must follow the trace.
int sfm_branch_resolve(int id)
{
  record_t *rc = &m.rec[id];
  thread_t *t = &m.thread[rc->tid];
  sent_t *op = &t->sent[rc->seq];

  if (!seq_in_flight(t, rc->seq) || !op->valid) return rc->mispredict;
  if (op->trace_idx >= 0 && op->trace_idx + 1 < t->count &&
      rc->next_pc != t->trace[op->trace_idx + 1].pc)
    error("thread %d seq %u: %s at %" PRIx64 " goes to %" PRIx64 ", the trace to %" PRIx64,
          rc->tid, rc->seq, rv_name(op->inst.op), op->pc, rc->next_pc,
          t->trace[op->trace_idx + 1].pc);
  return rc->mispredict;
}

// A correct-path conditional branch or JALR may be reported mispredicted
// at will. The kill then refetches the same committed path.
int sfm_force_mispredict(int id)
{
  record_t *rc = &m.rec[id];
  thread_t *t = &m.thread[rc->tid];
  sent_t *op = &t->sent[rc->seq];

  if (rc->mispredict) return 1;
  if (!seq_in_flight(t, rc->seq) || !op->valid || op->trace_idx < 0 ||
      op->inst.cls != OC_BRANCH || op->inst.op == RV_JAL || op->wrong_follow)
    return 0;
  op->planted_mispredict = 1;
  rc->mispredict = 1;
  return 1;
}

// A branch packet showed whether the branch holds a checkpoint
void sfm_branch_ckpt(int tid, int seq, int ckpt_valid)
{
  thread_t *t = &m.thread[tid];
  sent_t *op = &t->sent[(uint32_t)seq & m.seq_mask];

  if (!seq_in_flight(t, (uint32_t)seq & m.seq_mask) || !op->valid) return;
  if (ckpt_valid) op->ckpt_seen = 1;

  // Every packet of a branch shows the checkpoint it took at rename
  if (op->branch_uid && !op->ckpt_counted) {
    op->ckpt_counted = 1;
    if (!ckpt_valid) t->stat_fallbacks++;
  }
}

// Branches whose packets showed no checkpoint, since the last reset. The
// count equals the engine's fallback counter while no op of the thread is
// killed, since every renamed branch then issues.
int sfm_fallbacks(int tid)
{
  if (tid < 0 || tid >= m.threads) return 0;
  return (int)m.thread[tid].stat_fallbacks;
}

// Killed ops that had issued at least once, since the last reset
int sfm_killed_issued(int tid)
{
  if (tid < 0 || tid >= m.threads) return 0;
  return (int)m.thread[tid].stat_killed_issued;
}

// Killed branches whose checkpoint no packet showed, since the last reset
int sfm_killed_branches(int tid)
{
  if (tid < 0 || tid >= m.threads) return 0;
  return (int)m.thread[tid].stat_killed_branches;
}

// =============================================================================
// Rename wait monitor
// =============================================================================
// A thread that the ports show waiting for rename slots may be held by its
// own state instead. The oldest staged op is not visible, so every op that
// may be the oldest staged one is checked, and the thread counts as held
// when any of them is. The counts taken at thread select are bounded from
// above: every queue entry is held until its op issues, and every move and
// zero idiom is charged as an ordinary op.
enum {
  RES_ROB, RES_IREG, RES_FREG, RES_CKPT, RES_LD, RES_ST,
  RES_INT_A, RES_INT_B, RES_MEM, RES_Q9, RES_Q10, RES_COUNT
};

#define WAIT_SERIAL    1
#define WAIT_LIMIT     2
#define WAIT_CREDIT    4
#define SEG_ENTRIES    8

static int wait_limit[SFM_MAX_THREADS][RES_COUNT];
static int wait_reserve[SFM_MAX_THREADS][RES_COUNT];

void sfm_set_wait_limit(int tid, int res, int value)
{
  if (tid >= 0 && tid < SFM_MAX_THREADS && res >= 0 && res < RES_COUNT)
    wait_limit[tid][res] = value;
}

void sfm_set_wait_reserve(int tid, int res, int value)
{
  if (tid >= 0 && tid < SFM_MAX_THREADS && res >= 0 && res < RES_COUNT)
    wait_reserve[tid][res] = value;
}

static int is_serial(const sent_t *op)
{
  return op->inst.cls == OC_SYS || op->inst.cls == OC_AMO;
}

// The op holds its queue entry until it issues, and for a few cycles after
static int entry_held(const sent_t *op, int part, int lag)
{
  return op->issues[part] <= op->cancels[part] || m.cycle - op->issued_at[part] < lag;
}

static int fp_queue(void)
{
  return m.edge ? RES_Q9 : RES_Q10;
}

// Queue of each part, -1 for an ALU op that either integer queue takes
static void op_queues(const sent_t *op, int *main_queue, int *data_queue)
{
  *data_queue = -2;
  switch (op->inst.cls) {
    case OC_ALU:    *main_queue = -1; break;
    case OC_BRANCH: *main_queue = RES_INT_B; break;
    case OC_MUL:
    case OC_DIV:
    case OC_SYS:    *main_queue = RES_INT_A; break;
    case OC_FPU:
    case OC_FDIV:   *main_queue = fp_queue(); break;
    case OC_LOAD:   *main_queue = RES_MEM; break;
    case OC_STORE:
    case OC_AMO:
      *main_queue = RES_MEM;
      if (op_parts(&op->inst) == 2) *data_queue = RES_Q9;
      break;
    default:        *main_queue = -2; break;
  }
}

static int seg_max(int entries)
{
  return entries <= 0 ? 0 : (entries + SEG_ENTRIES - 2) / SEG_ENTRIES + 1;
}

static int needs_ld(const sent_t *op)
{
  return op->inst.cls == OC_LOAD || op->inst.cls == OC_AMO;
}

static int needs_st(const sent_t *op)
{
  return op->inst.cls == OC_STORE;
}

// Room for one more credit of the thread out of the pool that the engine
// holds, after the unmet reserves of the other active threads. Staged ops
// are counted as claims on the pool, and only ops whose slot is filled as
// meeting a reserve, so the room is a lower bound.
static long pool_room_min(int tid, int kind, int active)
{
  int res = kind ? RES_ST : RES_LD;
  long room = m.credit[kind];

  for (int u = 0; u < m.threads; u++) {
    thread_t *t = &m.thread[u];
    long filled = 0;
    if (t->trace)
      for (uint32_t s = t->rt_seq; s != t->fe_seq; s = seq_add(s, 1)) {
        const sent_t *op = &t->sent[s];
        if (!op->valid || !(kind ? needs_st(op) : needs_ld(op))) continue;
        if (op->filled) filled++;
        else room--;
      }
    if (u != tid && u < active && filled < wait_reserve[u][res])
      room -= wait_reserve[u][res] - filled;
  }
  return room;
}

// Slots of retired ops that the load-store queue has not yet granted back.
// Each may still count against its thread, and any thread may own them.
// The slot count is taken as the most ever granted or filled at once.
static long credits_in_transit(int kind)
{
  long live = 0;
  for (int u = 0; u < m.threads; u++) {
    thread_t *t = &m.thread[u];
    if (!t->trace) continue;
    for (uint32_t s = t->rt_seq; s != t->fe_seq; s = seq_add(s, 1)) {
      const sent_t *op = &t->sent[s];
      if (op->valid && op->filled && (kind ? needs_st(op) : needs_ld(op))) live++;
    }
  }
  live = m.credit_total[kind] - m.credit[kind] - live;
  return live > 0 ? live : 0;
}

// Checks the ops from first_back to last_back places before the newest
// accepted op, with the threads below active holding reserves, and returns
// WAIT_ flags
int sfm_wait_scan(int tid, int active, int first_back, int last_back, int queue_lag)
{
  thread_t *t = &m.thread[tid];
  const int *limit = wait_limit[tid];
  int flags = 0;
  int entries = 0, ireg = 0, freg = 0, ld = 0, st = 0;
  int queue[RES_COUNT] = {0};
  int flex = 0, serial = 0;
  int in_flight = (int)((t->fe_seq - t->rt_seq) & m.seq_mask);
  int ld_short = -1, st_short = -1;
  long ld_transit = -1, st_transit = -1;

  if (!t->trace || in_flight == 0) return 0;

  // An op that has issued was renamed, so the oldest staged op is younger
  for (int back = last_back; back <= first_back && back <= in_flight; back++) {
    const sent_t *op = &t->sent[seq_add(t->fe_seq, -back)];
    if (op->issues[PART_MAIN] + op->issues[PART_DATA] > 0) {
      first_back = back - 1;
      if (last_back > first_back) last_back = first_back > 0 ? first_back : 1;
      break;
    }
  }

  int pos = 0;
  for (uint32_t s = t->rt_seq; s != t->fe_seq; s = seq_add(s, 1), pos++) {
    const sent_t *op = &t->sent[s];
    int back = in_flight - pos;
    int main_queue, data_queue;

    // A candidate for the oldest staged op
    if (back <= first_back && back >= last_back) {
      op_queues(op, &main_queue, &data_queue);
      if (is_serial(op) ? pos > 0 : serial) flags |= WAIT_SERIAL;
      if (seg_max(entries + 1) > limit[RES_ROB]) flags |= WAIT_LIMIT;
      if (op->inst.rd.valid && !op->inst.rd.fp && op->inst.rd.idx != 0 &&
          ireg + 1 > limit[RES_IREG])
        flags |= WAIT_LIMIT;
      if (op->inst.rd.valid && op->inst.rd.fp && freg + 1 > limit[RES_FREG]) flags |= WAIT_LIMIT;
      if (needs_ld(op)) {
        if (ld_transit < 0) ld_transit = credits_in_transit(0);
        if (ld + ld_transit + 1 > limit[RES_LD]) flags |= WAIT_LIMIT;
      }
      if (needs_st(op)) {
        if (st_transit < 0) st_transit = credits_in_transit(1);
        if (st + st_transit + 1 > limit[RES_ST]) flags |= WAIT_LIMIT;
      }
      if (main_queue == -1 &&
          queue[RES_INT_A] + queue[RES_INT_B] + flex + 1 > limit[RES_INT_A] + limit[RES_INT_B])
        flags |= WAIT_LIMIT;
      if ((main_queue == RES_INT_A || main_queue == RES_INT_B) &&
          queue[main_queue] + flex + 1 > limit[main_queue])
        flags |= WAIT_LIMIT;
      if (main_queue >= RES_MEM && queue[main_queue] + 1 > limit[main_queue]) flags |= WAIT_LIMIT;
      if (data_queue >= 0 && queue[data_queue] + 1 > limit[data_queue]) flags |= WAIT_LIMIT;
      if (needs_ld(op)) {
        if (ld_short < 0) ld_short = pool_room_min(tid, 0, active) < 1;
        if (ld_short) flags |= WAIT_CREDIT;
      }
      if (needs_st(op)) {
        if (st_short < 0) st_short = pool_room_min(tid, 1, active) < 1;
        if (st_short) flags |= WAIT_CREDIT;
      }
    }

    // The op as one older than the next candidate
    if (!op->valid) continue;
    op_queues(op, &main_queue, &data_queue);
    entries++;
    if (op->inst.rd.valid && !op->inst.rd.fp && op->inst.rd.idx != 0) ireg++;
    if (op->inst.rd.valid && op->inst.rd.fp) freg++;
    if (needs_ld(op)) ld++;
    if (needs_st(op)) st++;
    if (is_serial(op)) serial = 1;
    if (main_queue == -1 && entry_held(op, PART_MAIN, queue_lag)) flex++;
    if (main_queue >= 0 && entry_held(op, PART_MAIN, queue_lag)) queue[main_queue]++;
    if (data_queue >= 0 && entry_held(op, PART_DATA, queue_lag)) queue[data_queue]++;
  }
  return flags;
}

// The op is the oldest the thread has not retired
int sfm_is_oldest(int tid, int seq)
{
  thread_t *t = &m.thread[tid];
  return ((uint32_t)seq & m.seq_mask) == t->rt_seq && t->rt_seq != t->fe_seq;
}

// Class and destination of an op in flight, zero when none is
int sfm_op_uop(int tid, int seq, int *cls, int *dst)
{
  thread_t *t = &m.thread[tid];
  uint32_t s = (uint32_t)seq & m.seq_mask;

  *cls = -1;
  *dst = 0;
  if (tid < 0 || tid >= m.threads || !seq_in_flight(t, s) || !t->sent[s].valid) return 0;
  *cls = t->sent[s].inst.cls;
  *dst = areg_bits(&t->sent[s].inst.rd);
  return 1;
}

int sfm_rec_mispredict(int id) { return m.rec[id].mispredict; }
int sfm_rec_latency(int id)    { return m.rec[id].latency; }
int sfm_rec_exc(int id)        { return m.rec[id].exc_cause; }
int sfm_rec_fflags(int id)     { return (int)m.rec[id].fflags; }
int sfm_rec_replay(int id)     { return m.rec[id].replay; }

// Result written into the register file model
void sfm_write(int id)
{
  record_t *r = &m.rec[id];
  if (r->used && r->dst_valid)
    m.prf[r->dst_fp][r->dst_preg] = r->value;
}

// The op's packet was dropped by a shadow kill, a bank conflict or a
// divider reject, so it must be issued once more.
void sfm_cancel(int id)
{
  record_t *r = &m.rec[id];
  thread_t *t = &m.thread[r->tid];
  if (!seq_in_flight(t, r->seq) || !t->sent[r->seq].valid) return;
  t->sent[r->seq].cancels[r->part]++;
  t->stat_cancels++;
}

// Completion driven to the engine; exc is the cause or -1
void sfm_complete(int id, int exc)
{
  record_t *r = &m.rec[id];
  thread_t *t = &m.thread[r->tid];
  sent_t *op;
  if (!seq_in_flight(t, r->seq)) return;
  op = &t->sent[r->seq];
  op->completed[r->part] = 1;
  op->fflags |= r->fflags;
  if (exc >= 0) {
    op->excepted = 1;
    op->exc_reported_cause = exc;
  }
}

// Branch resolution driven with mispredict set in this cycle
void sfm_resolved_mispredict(int id, int on_checkpoint)
{
  record_t *r = &m.rec[id];
  thread_t *t = &m.thread[r->tid];
  for (int e = 0; e < 8; e++)
    if (!t->expect[e].pending) {
      t->expect[e].pending = 1;
      t->expect[e].branch_seq = r->seq;
      t->expect[e].kill_cycle = m.cycle + 2;
      t->stat_mispredicts++;
      if (on_checkpoint)
        for (uint32_t s = t->rt_seq; s != r->seq; s = seq_add(s, 1))
          t->sent[s].before_mispredict = 1;
      if (on_checkpoint) t->stat_mispredicts_ckpt++;
      else t->stat_mispredicts_walk++;
      return;
    }
  error("thread %d: more than eight mispredicts pending", r->tid);
}

// =============================================================================
// Load and store credits
// =============================================================================
// kind 0 is a load slot, 1 a store slot
void sfm_credit_grant(int kind, int count)
{
  m.credit[kind] += count;
  m.grants[kind] += count;
  if (m.credit[kind] + m.filled[kind] > m.credit_total[kind])
    m.credit_total[kind] = m.credit[kind] + m.filled[kind];
}

// A slot-filling packet reached the load-store queue
void sfm_credit_fill(int kind, int tid, int seq)
{
  if (m.credit[kind] <= 0) {
    error("%s slot filled by thread %d seq %d with no credit granted", kind ? "store" : "load",
          tid, seq);
    return;
  }
  m.credit[kind]--;
  m.filled[kind]++;
  if (tid >= 0 && tid < m.threads) {
    thread_t *t = &m.thread[tid];
    uint32_t s = (uint32_t)seq & m.seq_mask;
    if (seq_in_flight(t, s) && t->sent[s].valid) t->sent[s].filled = 1;
  }
}

void sfm_credit_free(int kind)
{
  if (m.filled[kind] <= 0) {
    error("%s slot freed with none filled", kind ? "store" : "load");
    return;
  }
  m.filled[kind]--;
}

// =============================================================================
// Retire
// =============================================================================
int sfm_retire(int tid, int seq, int br_tag, int dst, int pdst, int store, int load, int fflags)
{
  thread_t *t;
  sent_t *op;
  const trace_rec_t *r;
  uint32_t s = (uint32_t)seq & m.seq_mask;
  int before = (int)m.errors;

  if (tid >= m.threads || !m.thread[tid].trace) {
    error("retire of thread %d, which is not running", tid);
    return -1;
  }
  t = &m.thread[tid];
  if (t->done) {
    error("thread %d: retire of seq %u after the program ended", tid, s);
    return -1;
  }
  if (s != t->rt_seq) {
    error("thread %d: retired seq %u, expected %u in program order", tid, s, t->rt_seq);
    return -1;
  }
  op = &t->sent[s];
  if (!op->valid || !seq_in_flight(t, s)) {
    error("thread %d: retired seq %u, which was never accepted or was killed", tid, s);
    return -1;
  }
  if (op->trace_idx != t->rt_idx) {
    error("thread %d: retired seq %u is a wrong-path op", tid, s);
    return -1;
  }
  for (int e = 0; e < 8; e++)
    if (t->expect[e].pending && seq_older(t->expect[e].branch_seq, s))
      error("thread %d: retired seq %u past the mispredicted branch %u", tid, s,
            t->expect[e].branch_seq);

  r = &t->trace[op->trace_idx];
  if (br_tag != op->br_tag)
    error("thread %d seq %u: br_tag %02x, expected %02x", tid, s, br_tag, op->br_tag);
  if (dst != areg_bits(&op->inst.rd))
    error("thread %d seq %u: retired destination %02x, expected %02x", tid, s, dst,
          areg_bits(&op->inst.rd));
  if (store != rv_is_store(&op->inst) || load != rv_is_load(&op->inst))
    error("thread %d seq %u: store %d load %d flags wrong for %s", tid, s, store, load,
          rv_name(op->inst.op));
  if (op->excepted)
    error("thread %d seq %u: op with an exception retired", tid, s);

  // Completion and reissue counts
  int eliminated = uop_is_zero_idiom(&op->inst) || uop_is_move(&op->inst);
  int parts = op_parts(&op->inst);
  for (int p = 0; p < parts; p++) {
    if (!op->issues[p] && !eliminated)
      error("thread %d seq %u: %s retired without being issued", tid, s, rv_name(op->inst.op));
    else if (op->issues[p] && !op->completed[p])
      error("thread %d seq %u: %s retired before its completion", tid, s, rv_name(op->inst.op));
    if (op->issues[p] && op->issues[p] != 1 + op->cancels[p])
      error("thread %d seq %u: %s issued %d times for %d cancels", tid, s, rv_name(op->inst.op),
            op->issues[p], op->cancels[p]);
  }
  if (!op->issues[0] && eliminated) {
    if (uop_is_zero_idiom(&op->inst)) t->stat_zero_idioms++;
    else t->stat_moves_elim++;
    if (!uop_is_zero_idiom(&op->inst) && op->before_mispredict) t->stat_moves_ckpt++;
  }

  // Register value
  if (op->inst.rd.valid) {
    int fp = op->inst.rd.fp;
    uint64_t v = 0;
    if (pdst >= m.pregs[fp])
      error("thread %d seq %u: pdst %d out of range", tid, s, pdst);
    else
      v = m.prf[fp][pdst];
    if (op->dst_seen && pdst != op->dst_tag)
      error("thread %d seq %u: pdst %d, the op was issued to %d", tid, s, pdst, op->dst_tag);
    if (!op->issues[0] && uop_is_zero_idiom(&op->inst) && pdst != 0)
      error("thread %d seq %u: zero idiom retired to pdst %d", tid, s, pdst);
    if (!op->issues[0] && uop_is_move(&op->inst)) {
      const rv_reg_t *src = &op->inst.rs[0];
      int from = t->cmap[src->fp * 32 + src->idx];
      if (pdst != from)
        error("thread %d seq %u: eliminated move retired to pdst %d, its source %c%d holds %d",
              tid, s, pdst, src->fp ? 'f' : 'x', src->idx, from);
    }
    if (!r->has_dst || v != r->value)
      error("thread %d seq %u pc %" PRIx64 " %s: %c%d = %016" PRIx64 ", trace %016" PRIx64, tid,
            s, r->pc, rv_name(op->inst.op), fp ? 'f' : 'x', op->inst.rd.idx, v, r->value);

    // Mapping state
    int a = fp * 32 + op->inst.rd.idx;
    if (pdst != 0) {
      for (int o = 0; o < m.threads; o++)
        for (int b = 0; b < 64; b++) {
          if ((b >= 32) != fp || m.thread[o].cmap[b] != pdst || (o == tid && b == a)) continue;
          if (o != tid && ctl_releasing(o, fp, pdst)) continue;
          if (o != tid || !uop_is_move(&op->inst))
            error("thread %d seq %u: pdst %d is also committed to thread %d %c%d", tid, s, pdst,
                  o, b >= 32 ? 'f' : 'x', b & 31);
        }
      if (m.owner[fp][pdst] == tid * SFM_SEQ_SPACE + (int)s) m.owner[fp][pdst] = -1;
    } else if (r->value != 0) {
      error("thread %d seq %u: retired to register 0 with a non-zero result", tid, s);
    }
    t->cmap[a] = pdst;
  }

  // Memory
  if (rv_is_load(&op->inst) || rv_is_store(&op->inst)) {
    if (op->addr_seen && op->addr != r->addr)
      error("thread %d seq %u: %s address %016" PRIx64 ", trace %016" PRIx64, tid, s,
            rv_name(op->inst.op), op->addr, r->addr);
  }
  if (rv_is_store(&op->inst) && op->sdata_seen && op->sdata != r->sdata)
    error("thread %d seq %u: store data %016" PRIx64 ", trace %016" PRIx64, tid, s, op->sdata,
          r->sdata);

  // Accrued FP flags
  t->fflags |= (uint32_t)fflags & 0x1f;
  if (t->fflags != r->fflags)
    error("thread %d seq %u: accrued fflags %02x, trace %02x", tid, s, t->fflags, r->fflags);

  op->valid = 0;
  t->rt_seq = seq_add(t->rt_seq, 1);
  t->rt_idx++;
  t->stat_retired++;
  if (t->rt_idx == t->count) t->done = 1;
  return (int)m.errors - before;
}

// =============================================================================
// Status
// =============================================================================
int sfm_done(int tid)     { return m.thread[tid].done; }
int sfm_retired(int tid)  { return (int)m.thread[tid].stat_retired; }
int sfm_errors(void)      { return (int)m.errors; }

// Eliminated moves that a checkpoint restore of a younger branch kept
int sfm_moves_across_mispredict(int tid)
{
  return (int)m.thread[tid].stat_moves_ckpt;
}

// Oldest op of the thread, for a hang report
void sfm_describe_oldest(int tid)
{
  thread_t *t = &m.thread[tid];
  sent_t *op = &t->sent[t->rt_seq];

  printf("load slots: %ld granted and unfilled, %ld filled, %ld grants in all; "
         "store slots: %ld, %ld, %ld\n", m.credit[0], m.filled[0], m.grants[0], m.credit[1],
         m.filled[1], m.grants[1]);
  if (t->rt_seq == t->fe_seq || !op->valid) {
    printf("thread %d: no op in flight, next sequence %u, trace index %d\n", tid, t->fe_seq,
           t->fetch_idx);
    return;
  }
  printf("thread %d: oldest op seq %u pc %" PRIx64 " %s, issued %d/%d, cancelled %d/%d, "
         "completed %d/%d, exception %d\n", tid, t->rt_seq, op->pc, rv_name(op->inst.op),
         op->issues[0], op->issues[1], op->cancels[0], op->cancels[1], op->completed[0],
         op->completed[1], op->excepted ? op->exc_reported_cause : -1);
}

void sfm_report(void)
{
  for (int tid = 0; tid < m.threads; tid++) {
    thread_t *t = &m.thread[tid];
    if (!t->trace) continue;
    printf("thread %d: retired %ld of %d, mispredicts %ld (checkpoint %ld, walk %ld), traps %ld, "
           "refetches %ld, cancels %ld, moves eliminated %ld (%ld across a checkpoint restore), "
           "zero idioms %ld, wrong-path ops %ld\n",
           tid, t->stat_retired, t->count, t->stat_mispredicts, t->stat_mispredicts_ckpt,
           t->stat_mispredicts_walk, t->stat_traps, t->stat_refetches, t->stat_cancels,
           t->stat_moves_elim, t->stat_moves_ckpt, t->stat_zero_idioms, t->stat_wrong_ops);
  }
}

// =============================================================================
// Thread control
// =============================================================================
// A stop (park or offline) ends with one flush kill at the next op to retire,
// with or without a park trap report. An interrupt kills at the same point
// with an interrupt trap report, once per rise of its request.
#define CTL_REPORT_NONE     0
#define CTL_REPORT_REQUIRED 1
#define CTL_REPORT_EITHER   2
#define TRAP_INTERRUPT      1
#define TRAP_PARK           2
#define CTL_KEEPS           0
#define CTL_RELEASES        1
#define CTL_UNDECIDED       2

static struct {
  int     stop_armed;
  int     stop_report;
  int     stop_reported;
  long    stops;
  int     irq_armed;
  int     irq_taken;
  long    irqs;
  int     releasing;
  uint8_t held[2][SFM_MAX_PREGS];
  long    held_count;
  long    taken_undecided;
  long    released;
  long    reused;
} ctl[SFM_MAX_THREADS];

void sfm_ctl_stop(int tid, int report)
{
  ctl[tid].stop_armed    = 1;
  ctl[tid].stop_report   = report;
  ctl[tid].stop_reported = 0;
}

void sfm_ctl_stop_cancel(int tid)
{
  ctl[tid].stop_armed = 0;
}

int sfm_ctl_stop_pending(int tid)
{
  return ctl[tid].stop_armed;
}

long sfm_ctl_stops(int tid)
{
  return ctl[tid].stops;
}

void sfm_ctl_irq(int tid, int level)
{
  if (level && !ctl[tid].irq_armed) ctl[tid].irq_taken = 0;
  ctl[tid].irq_armed = level;
}

int sfm_ctl_irq_taken(int tid)
{
  return ctl[tid].irq_taken;
}

long sfm_ctl_irqs(int tid)
{
  return ctl[tid].irqs;
}

// Trap reports name the next op to retire, with its tag, or the next
// sequence number and a zero tag when the thread has nothing in flight
static void ctl_check_point(int tid, const char *what, uint32_t s, int brtag)
{
  thread_t *t = &m.thread[tid];
  int expect_tag = (t->rt_seq != t->fe_seq && t->sent[s].valid) ? t->sent[s].br_tag : 0;

  if (s != t->rt_seq)
    error("thread %d: %s trap names %u, the next op to retire is %u", tid, what, s, t->rt_seq);
  else if (brtag != expect_tag)
    error("thread %d: %s trap br_tag %02x, expected %02x", tid, what, brtag, expect_tag);
}

static int ctl_trap(int tid, int kind, int cause, uint32_t s, int brtag)
{
  if (kind == TRAP_INTERRUPT) {
    if (!ctl[tid].irq_armed || ctl[tid].irq_taken) {
      error("thread %d: interrupt trap with no interrupt request pending", tid);
      return 1;
    }
    ctl_check_point(tid, "interrupt", s, brtag);
    if (cause != 0) error("thread %d: interrupt trap cause %d, expected zero", tid, cause);
    ctl[tid].irq_taken = 1;
    ctl[tid].irqs++;
    return 1;
  }
  if (kind == TRAP_PARK) {
    if (!ctl[tid].stop_armed || ctl[tid].stop_report == CTL_REPORT_NONE) {
      error("thread %d: park trap with no park pending", tid);
      return 1;
    }
    ctl_check_point(tid, "park", s, brtag);
    if (cause != 0) error("thread %d: park trap cause %d, expected zero", tid, cause);
    ctl[tid].stop_armed    = 0;
    ctl[tid].stop_reported = 1;
    ctl[tid].stops++;
    return 1;
  }
  return 0;
}

// A flush kill without a report: only a stop that may go without one
static int ctl_kill(int tid, uint32_t k)
{
  thread_t *t = &m.thread[tid];

  if (!ctl[tid].stop_armed) return 0;
  if (ctl[tid].stop_report == CTL_REPORT_REQUIRED) {
    error("thread %d: park flush at %u without its park trap report", tid, k);
    return 0;
  }
  if (k != t->rt_seq)
    error("thread %d: stop flush at %u, the next op to retire is %u", tid, k, t->rt_seq);
  ctl[tid].stop_armed = 0;
  ctl[tid].stops++;

  // A thread going offline gives its committed registers back from here on.
  // After a flush without a report the thread may still park with them, so
  // other threads may take them, and the testbench settles the case once the
  // thread has reached PARKED or OFFLINE.
  if (ctl[tid].stop_report != CTL_REPORT_REQUIRED) {
    ctl[tid].releasing       = (ctl[tid].stop_report == CTL_REPORT_NONE) ? CTL_RELEASES : CTL_UNDECIDED;
    ctl[tid].held_count      = 0;
    ctl[tid].taken_undecided = 0;
    memset(ctl[tid].held, 0, sizeof ctl[tid].held);
    for (int a = 0; a < 64; a++)
      if (t->cmap[a] > 0) {
        ctl[tid].held[a >= 32][t->cmap[a]] = 1;
        ctl[tid].held_count++;
      }
    if (ctl[tid].releasing == CTL_RELEASES) ctl[tid].released += ctl[tid].held_count;
  }
  return 1;
}

// Where a stop that could end either way has gone. A thread that parked
// keeps its committed registers, so none of them may have been taken.
void sfm_ctl_settle(int tid, int offline)
{
  if (ctl[tid].releasing != CTL_UNDECIDED) {
    if (offline && ctl[tid].stop_reported)
      error("thread %d went offline after a park flush with its report", tid);
    return;
  }
  if (offline) {
    ctl[tid].releasing = CTL_RELEASES;
    ctl[tid].released += ctl[tid].held_count;
    return;
  }
  if (ctl[tid].taken_undecided > 0)
    error("thread %d parked with its registers, but %ld of them were taken by other threads during its stop",
          tid, ctl[tid].taken_undecided);
  ctl[tid].releasing = CTL_KEEPS;
}

// A register committed to a thread that is being released may be taken by
// another thread. Each one is counted the first time it is taken.
static int ctl_releasing(int tid, int fp, int preg)
{
  if (ctl[tid].releasing == CTL_KEEPS) return 0;
  if (ctl[tid].held[fp][preg]) {
    ctl[tid].held[fp][preg] = 0;
    ctl[tid].reused++;
    if (ctl[tid].releasing == CTL_UNDECIDED) ctl[tid].taken_undecided++;
  }
  return 1;
}

// The thread is online again, after sfm_restart_thread cleared its maps
void sfm_ctl_online(int tid)
{
  ctl[tid].releasing = CTL_KEEPS;
}

long sfm_ctl_released(int tid)
{
  return ctl[tid].released;
}

long sfm_ctl_reused(int tid)
{
  return ctl[tid].reused;
}

void sfm_ctl_reset(void)
{
  memset(ctl, 0, sizeof ctl);
}

// -----------------------------------------------------------------------------
// Committed registers
// -----------------------------------------------------------------------------
// Registers other than 0 that the committed maps hold, counted once each,
// over the threads that keep theirs. A thread that went offline has given
// its maps back, although they stay in place here until it restarts.
int sfm_committed_regs(int tid, int fp)
{
  uint8_t seen[SFM_MAX_PREGS];
  int     count = 0;

  memset(seen, 0, sizeof seen);
  for (int o = 0; o < m.threads; o++) {
    if ((tid >= 0 && o != tid) || ctl[o].releasing == CTL_RELEASES) continue;
    for (int a = fp ? 32 : 0; a < (fp ? 64 : 32); a++) {
      int p = m.thread[o].cmap[a];
      if (p > 0 && !seen[p]) {
        seen[p] = 1;
        count++;
      }
    }
  }
  return count;
}

// Physical register and value that the committed map of a thread names
int sfm_committed_preg(int tid, int areg)
{
  return m.thread[tid].cmap[areg & 63];
}

uint64_t sfm_committed_value(int tid, int areg)
{
  int a = areg & 63;
  return m.prf[a >= 32][m.thread[tid].cmap[a]];
}
