// =============================================================================
// sf_class_mix.c : op class mix and ALU-port ceiling of traces
// =============================================================================

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sf_rv.h"

enum {
  MIX_ALU, MIX_BRANCH, MIX_MUL, MIX_DIV, MIX_LOAD, MIX_STORE, MIX_AMO, MIX_FP, MIX_SYS,
  MIX_MOVE, MIX_ZERO, MIX_KINDS
};

static const char *kind_name[MIX_KINDS] = {
  "alu", "branch", "mul", "div", "load", "store", "amo", "fp", "sys", "move", "zero"
};

typedef struct {
  long count[MIX_KINDS];
  long total;
} mix_t;

// Class-mix rule of the memory kernel set, in percent of all ops
typedef struct {
  const char *name;
  int         low;
  int         high;
} limit_t;

enum { RULE_LOAD, RULE_STORE, RULE_BRANCH, RULE_ALU_PORT, RULE_LIMITS };

static const limit_t rule[RULE_LIMITS] = {
  { "load",         20,  30 },
  { "store",         8,  14 },
  { "branch",       10,  20 },
  { "alu_port_ops",  0,  66 },
};

// -----------------------------------------------------------------------------
// Eliminated ops, by the reference model's rules
// -----------------------------------------------------------------------------
// The main build eliminates integer and FP register moves, and both builds
// complete zero idioms at rename.
static int is_move(const rv_inst_t *i, int move_elim)
{
  if (!move_elim || !i->rd.valid) return 0;
  if (i->cls == OC_ALU && i->func == F_ADD && i->use_imm && i->imm == 0 && i->rs[0].valid &&
      !i->rs[0].fp && i->rs[0].idx != 0 && !i->rd.fp)
    return 1;
  if (i->cls == OC_FPU && i->func == F_FSGNJ_D && i->rs[0].valid && i->rs[1].valid &&
      i->rs[0].idx == i->rs[1].idx && i->rd.fp)
    return 1;
  return 0;
}

static int is_zero_idiom(const rv_inst_t *i)
{
  int same = i->rs[0].valid && i->rs[1].valid && !i->use_imm && !i->rs[0].fp &&
             !i->rs[1].fp && i->rs[0].idx == i->rs[1].idx;

  if (i->cls != OC_ALU || !i->rd.valid || i->rd.fp) return 0;
  if (same && (i->func == F_XOR || i->func == F_SUB)) return 1;
  if (i->func == F_ADD && i->use_imm && i->imm == 0 && (!i->rs[0].valid || i->rs[0].idx == 0))
    return 1;
  return 0;
}

static int kind_of(const rv_inst_t *i, int move_elim)
{
  if (is_zero_idiom(i)) return MIX_ZERO;
  if (is_move(i, move_elim)) return MIX_MOVE;
  switch (i->cls) {
    case OC_ALU:    return MIX_ALU;
    case OC_BRANCH: return MIX_BRANCH;
    case OC_MUL:    return MIX_MUL;
    case OC_DIV:    return MIX_DIV;
    case OC_LOAD:   return MIX_LOAD;
    case OC_STORE:  return MIX_STORE;
    case OC_AMO:    return MIX_AMO;
    case OC_FPU:
    case OC_FDIV:   return MIX_FP;
    default:        return MIX_SYS;
  }
}

// -----------------------------------------------------------------------------
// One trace
// -----------------------------------------------------------------------------
static void read_trace(const char *path, long limit, int move_elim, mix_t *mix)
{
  FILE    *f = fopen(path, "r");
  char     line[512];
  long     line_no = 0;

  if (!f) {
    fprintf(stderr, "sf_class_mix: cannot open %s\n", path);
    exit(1);
  }
  while ((limit < 0 || mix->total < limit) && fgets(line, sizeof line, f)) {
    uint64_t  pc;
    unsigned  raw;
    rv_inst_t inst;

    line_no++;
    if (sscanf(line, "%" SCNx64 " %x", &pc, &raw) != 2) {
      fprintf(stderr, "sf_class_mix: %s line %ld not parsed\n", path, line_no);
      exit(1);
    }
    memset(&inst, 0, sizeof inst);
    if (rv_decode(raw, &inst) || inst.op == RV_ILLEGAL) {
      fprintf(stderr, "sf_class_mix: %s line %ld, word %08x not decoded\n", path, line_no, raw);
      exit(1);
    }
    mix->count[kind_of(&inst, move_elim)]++;
    mix->total++;
  }
  fclose(f);
  if (mix->total == 0) {
    fprintf(stderr, "sf_class_mix: %s holds no instruction\n", path);
    exit(1);
  }
}

// -----------------------------------------------------------------------------
// Report
// -----------------------------------------------------------------------------
// An op that needs an ALU port is a plain ALU op, a branch or jump, a
// multiply, a divide or a system op. Renamed ops per cycle cannot pass the
// port count of a group divided by the share of ops that need it. Both
// builds resolve branches on two ports, load on two and take stores on one
// address port. Multiply has one port, which the edge build shares with
// divide.
static double bound(long ops, long total, int ports)
{
  return ops ? (double)ports * (double)total / (double)ops : 1e9;
}

static long alu_port_ops(const mix_t *mix)
{
  const long *n = mix->count;

  return n[MIX_ALU] + n[MIX_BRANCH] + n[MIX_MUL] + n[MIX_DIV] + n[MIX_SYS];
}

static void report(const char *build, const char *name, const mix_t *mix, int edge)
{
  const long *n = mix->count;
  long        alu_ops = alu_port_ops(mix);
  double      alu_ceiling = bound(alu_ops, mix->total, edge ? 3 : 4);
  double      group[4];
  const char *group_name[4] = { "branch", "mul", "load", "store" };
  double      ceiling = alu_ceiling;
  const char *binding = "alu";

  group[0] = bound(n[MIX_BRANCH], mix->total, 2);
  group[1] = bound(n[MIX_MUL] + (edge ? n[MIX_DIV] : 0), mix->total, 1);
  group[2] = bound(n[MIX_LOAD] + n[MIX_AMO], mix->total, 2);
  group[3] = bound(n[MIX_STORE] + n[MIX_AMO], mix->total, 1);
  for (int g = 0; g < 4; g++)
    if (group[g] < ceiling) {
      ceiling = group[g];
      binding = group_name[g];
    }

  printf("MIX %s %-12s ops %7ld", build, name, mix->total);
  for (int k = 0; k < MIX_KINDS; k++)
    printf(" %s %.1f", kind_name[k], 100.0 * (double)n[k] / (double)mix->total);
  printf(" alu_port_ops %.1f alu_ceiling %.2f port_ceiling %.2f %s\n",
         100.0 * (double)alu_ops / (double)mix->total, alu_ceiling, ceiling, binding);
}

// -----------------------------------------------------------------------------
// Rule check, on exact counts so that no rounding passes a share
// -----------------------------------------------------------------------------
static int check_rule(const char *build, const char *name, const mix_t *mix)
{
  long ops[RULE_LIMITS];
  int  broken = 0;

  ops[RULE_LOAD]     = mix->count[MIX_LOAD];
  ops[RULE_STORE]    = mix->count[MIX_STORE];
  ops[RULE_BRANCH]   = mix->count[MIX_BRANCH];
  ops[RULE_ALU_PORT] = alu_port_ops(mix);
  for (int r = 0; r < RULE_LIMITS; r++) {
    double share = 100.0 * (double)ops[r] / (double)mix->total;
    if (ops[r] * 100 < mix->total * rule[r].low || ops[r] * 100 > mix->total * rule[r].high) {
      printf("RULE %s %-12s FAIL %s %.2f%% outside %d%% to %d%%\n", build, name, rule[r].name,
             share, rule[r].low, rule[r].high);
      broken = 1;
    }
  }
  if (!broken) printf("RULE %s %-12s pass\n", build, name);
  return broken;
}

int main(int argc, char **argv)
{
  mix_t all;
  int   edge;
  int   check = 0;
  int   broken = 0;

  if (argc > 1 && !strcmp(argv[1], "--rule")) {
    check = 1;
    argv++;
    argc--;
  }
  if (argc < 3 || (strcmp(argv[1], "main") && strcmp(argv[1], "edge"))) {
    fprintf(stderr, "usage: sf_class_mix [--rule] main|edge trace[:ops]...\n");
    return 1;
  }
  edge = !strcmp(argv[1], "edge");

  memset(&all, 0, sizeof all);
  for (int a = 2; a < argc; a++) {
    mix_t       mix;
    char        path[512];
    char       *colon;
    const char *name;
    char        label[512];
    long        limit = -1;

    // A trace may be given as path:ops to count only its first ops
    snprintf(path, sizeof path, "%s", argv[a]);
    colon = strrchr(path, ':');
    if (colon) {
      *colon = 0;
      limit = strtol(colon + 1, NULL, 10);
    }
    name = strrchr(path, '/');
    memset(&mix, 0, sizeof mix);
    read_trace(path, limit, !edge, &mix);
    snprintf(label, sizeof label, "%s", name ? name + 1 : path);
    if (strstr(label, ".trace")) *strstr(label, ".trace") = 0;
    report(argv[1], label, &mix, edge);
    if (check) broken |= check_rule(argv[1], label, &mix);
    for (int k = 0; k < MIX_KINDS; k++) all.count[k] += mix.count[k];
    all.total += mix.total;
  }
  report(argv[1], "set", &all, edge);
  if (check) broken |= check_rule(argv[1], "set", &all);
  return broken;
}
