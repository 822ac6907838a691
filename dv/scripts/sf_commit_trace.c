// =============================================================================
// sf_commit_trace.c : QEMU CPU log to per-instruction commit trace
// =============================================================================

#include <elf.h>
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sf_rv.h"

// -----------------------------------------------------------------------------
// Program image
// -----------------------------------------------------------------------------
typedef struct {
  uint64_t       vaddr;
  uint64_t       size;
  unsigned char *bytes;
} segment_t;

static segment_t segments[8];
static int       num_segments;

static void fail(const char *what, const char *detail)
{
  fprintf(stderr, "sf_commit_trace: %s: %s\n", what, detail);
  exit(1);
}

static void load_elf(const char *path)
{
  FILE *f = fopen(path, "rb");
  Elf64_Ehdr eh;

  if (!f) fail("cannot open", path);
  if (fread(&eh, sizeof eh, 1, f) != 1 || memcmp(eh.e_ident, ELFMAG, SELFMAG) ||
      eh.e_ident[EI_CLASS] != ELFCLASS64 || eh.e_machine != EM_RISCV)
    fail("not an RV64 ELF file", path);

  for (int i = 0; i < eh.e_phnum; i++) {
    Elf64_Phdr ph;
    fseek(f, (long)(eh.e_phoff + (uint64_t)i * eh.e_phentsize), SEEK_SET);
    if (fread(&ph, sizeof ph, 1, f) != 1) fail("short program header", path);
    if (ph.p_type != PT_LOAD || !(ph.p_flags & PF_X)) continue;
    if (num_segments == 8) fail("too many segments", path);
    segment_t *s = &segments[num_segments++];
    s->vaddr = ph.p_vaddr;
    s->size = ph.p_filesz;
    s->bytes = malloc(ph.p_filesz);
    fseek(f, (long)ph.p_offset, SEEK_SET);
    if (fread(s->bytes, 1, ph.p_filesz, f) != ph.p_filesz) fail("short segment", path);
  }
  fclose(f);
}

static uint32_t fetch(uint64_t pc)
{
  for (int i = 0; i < num_segments; i++) {
    segment_t *s = &segments[i];
    if (pc >= s->vaddr && pc + 2 <= s->vaddr + s->size) {
      const unsigned char *p = s->bytes + (pc - s->vaddr);
      uint32_t w = (uint32_t)p[0] | ((uint32_t)p[1] << 8);
      if ((w & 3u) == 3u && pc + 4 <= s->vaddr + s->size)
        w |= ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
      return w;
    }
  }
  return 0;
}

// -----------------------------------------------------------------------------
// CPU state blocks
// -----------------------------------------------------------------------------
typedef struct {
  uint64_t pc;
  uint64_t x[32];
  uint64_t f[32];
  uint64_t fcsr;
  unsigned seen;
} state_t;

#define SEEN_ALL 0x7u

// Reads one " pc ..." block; returns 0 at end of file.
static int read_state(FILE *log, state_t *st, long *line_no)
{
  char line[512];
  int have_pc = 0;

  memset(st, 0, sizeof *st);
  while (fgets(line, sizeof line, log)) {
    char *tok;
    char *save = NULL;
    (*line_no)++;

    tok = strtok_r(line, " \t\n", &save);
    if (!tok) continue;

    if (!strcmp(tok, "pc")) {
      if (have_pc) fail("pc without a register dump", "log");
      st->pc = strtoull(strtok_r(NULL, " \t\n", &save), NULL, 16);
      have_pc = 1;
      continue;
    }
    if (!have_pc) {
      char msg[64];
      snprintf(msg, sizeof msg, "line %ld", *line_no);
      fail("unparsed log line", msg);
    }
    if (!strcmp(tok, "fcsr")) {
      st->fcsr = strtoull(strtok_r(NULL, " \t\n", &save), NULL, 16);
      continue;
    }

    while (tok) {
      char *val = strtok_r(NULL, " \t\n", &save);
      int idx;
      if (!val || (tok[0] != 'x' && tok[0] != 'f') || sscanf(tok + 1, "%d", &idx) != 1 ||
          idx < 0 || idx > 31) {
        char msg[64];
        snprintf(msg, sizeof msg, "line %ld", *line_no);
        fail("unparsed log line", msg);
      }
      if (tok[0] == 'x') st->x[idx] = strtoull(val, NULL, 16);
      else st->f[idx] = strtoull(val, NULL, 16);
      if (idx == 31) st->seen |= (tok[0] == 'x') ? 1u : 2u;
      tok = strtok_r(NULL, " \t\n", &save);
    }
    if (st->seen == 3u) {
      st->seen = SEEN_ALL;
      return 1;
    }
  }
  if (have_pc) fail("log ends inside a register dump", "log");
  return 0;
}

// -----------------------------------------------------------------------------
// Replay check
// -----------------------------------------------------------------------------
// The testbench executes with sf_rv.c, so every traced instruction is also
// executed here from the logged state and must reproduce QEMU's result.
static void check(const rv_inst_t *inst, const state_t *cur, const state_t *next)
{
  uint64_t src[3];
  uint64_t expect = 0;
  rv_result_t res;
  char msg[96];

  for (int k = 0; k < 3; k++) {
    const rv_reg_t *r = &inst->rs[k];
    src[k] = !r->valid ? 0 : r->fp ? cur->f[r->idx] : cur->x[r->idx];
  }
  if (inst->rd.valid)
    expect = inst->rd.fp ? next->f[inst->rd.idx] : next->x[inst->rd.idx];

  rv_execute(inst, cur->pc, src, expect, &res);

  if (res.next_pc != next->pc || (inst->rd.valid && res.value != expect) ||
      ((cur->fcsr | res.fflags) & 0x1f) != (next->fcsr & 0x1f)) {
    snprintf(msg, sizeof msg, "pc %016" PRIx64 " %s value %016" PRIx64 " flags %02x",
             cur->pc, rv_name(inst->op), res.value, res.fflags);
    fail("replay differs from QEMU", msg);
  }
}

// -----------------------------------------------------------------------------
// Trace
// -----------------------------------------------------------------------------
// Line: pc insn dest value address store-data fflags
static void emit(FILE *out, const state_t *cur, const state_t *next)
{
  rv_inst_t inst;
  uint32_t raw = fetch(cur->pc);
  char msg[64];

  if (!raw || rv_decode(raw, &inst)) {
    snprintf(msg, sizeof msg, "pc %016" PRIx64 " word %08x", cur->pc, raw);
    fail("unsupported instruction", msg);
  }

  fprintf(out, "%016" PRIx64 " %08x", cur->pc, inst.raw);

  if (inst.rd.valid && next) {
    uint64_t v = inst.rd.fp ? next->f[inst.rd.idx] : next->x[inst.rd.idx];
    fprintf(out, " %c%d %016" PRIx64, inst.rd.fp ? 'f' : 'x', inst.rd.idx, v);
  } else {
    fprintf(out, " - -");
  }

  if (rv_is_load(&inst) || rv_is_store(&inst)) {
    uint64_t base = inst.rs[0].valid ? cur->x[inst.rs[0].idx] : 0;
    fprintf(out, " %016" PRIx64, base + (uint64_t)inst.imm);
  } else {
    fprintf(out, " -");
  }

  if (rv_is_store(&inst)) {
    uint64_t d = !inst.rs[1].valid ? 0 :
                 inst.rs[1].fp ? cur->f[inst.rs[1].idx] : cur->x[inst.rs[1].idx];
    if (inst.mem_bytes < 8) d &= (1ull << (8 * inst.mem_bytes)) - 1;
    fprintf(out, " %016" PRIx64, d);
  } else {
    fprintf(out, " -");
  }

  fprintf(out, " %02" PRIx64 "\n", (next ? next->fcsr : cur->fcsr) & 0x1f);

  if (next)
    check(&inst, cur, next);
}

int main(int argc, char **argv)
{
  FILE *log;
  FILE *out;
  state_t a, b;
  long line_no = 0;
  long count = 0;

  if (argc != 4) {
    fprintf(stderr, "usage: sf_commit_trace program.elf qemu.log trace.txt\n");
    return 2;
  }
  load_elf(argv[1]);
  log = fopen(argv[2], "r");
  if (!log) fail("cannot open", argv[2]);
  out = fopen(argv[3], "w");
  if (!out) fail("cannot create", argv[3]);

  if (!read_state(log, &a, &line_no)) fail("empty log", argv[2]);
  while (read_state(log, &b, &line_no)) {
    emit(out, &a, &b);
    a = b;
    count++;
  }

  // The last instruction must be the exit call, which writes nothing.
  if (fetch(a.pc) != 0x00000073u || a.x[17] != 93)
    fail("trace does not end in the exit call", argv[2]);
  emit(out, &a, NULL);
  count++;

  if (fclose(out)) fail("write error", argv[3]);
  fclose(log);
  printf("sf_commit_trace: %ld instructions\n", count + 0);
  return 0;
}
