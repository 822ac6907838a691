// =============================================================================
// sf_rv.c : RV64GC decode and execute for the testbench models
// =============================================================================

#include "sf_rv.h"

#include <fenv.h>
#include <math.h>
#include <string.h>

// =============================================================================
// Operation table
// =============================================================================
// Destination and source kinds: 0 none, 'x' integer, 'f' floating point
typedef struct {
  const char *name;
  int         cls;
  int         func;
  char        rd;
  char        rs1;
  char        rs2;
  char        rs3;
  int         use_imm;
  int         mem_bytes;
} op_info_t;

static const op_info_t op_table[RV_NUM_OPS] = {
  [RV_ILLEGAL]  = {"illegal", OC_SYS,    63, 0,   0,   0,   0,   0, 0},
  [RV_LUI]      = {"lui",     OC_ALU,    15, 'x', 0,   0,   0,   1, 0},
  [RV_AUIPC]    = {"auipc",   OC_ALU,    16, 'x', 0,   0,   0,   1, 0},
  [RV_JAL]      = {"jal",     OC_BRANCH, F_JAL,  'x', 0,   0,   0, 1, 0},
  [RV_JALR]     = {"jalr",    OC_BRANCH, F_JALR, 'x', 'x', 0,   0, 1, 0},
  [RV_BEQ]      = {"beq",     OC_BRANCH, 32, 0,   'x', 'x', 0,   1, 0},
  [RV_BNE]      = {"bne",     OC_BRANCH, 33, 0,   'x', 'x', 0,   1, 0},
  [RV_BLT]      = {"blt",     OC_BRANCH, 34, 0,   'x', 'x', 0,   1, 0},
  [RV_BGE]      = {"bge",     OC_BRANCH, 35, 0,   'x', 'x', 0,   1, 0},
  [RV_BLTU]     = {"bltu",    OC_BRANCH, 36, 0,   'x', 'x', 0,   1, 0},
  [RV_BGEU]     = {"bgeu",    OC_BRANCH, 37, 0,   'x', 'x', 0,   1, 0},
  [RV_LB]       = {"lb",      OC_LOAD,   0,  'x', 'x', 0,   0,   1, 1},
  [RV_LH]       = {"lh",      OC_LOAD,   1,  'x', 'x', 0,   0,   1, 2},
  [RV_LW]       = {"lw",      OC_LOAD,   2,  'x', 'x', 0,   0,   1, 4},
  [RV_LD]       = {"ld",      OC_LOAD,   3,  'x', 'x', 0,   0,   1, 8},
  [RV_LBU]      = {"lbu",     OC_LOAD,   4,  'x', 'x', 0,   0,   1, 1},
  [RV_LHU]      = {"lhu",     OC_LOAD,   5,  'x', 'x', 0,   0,   1, 2},
  [RV_LWU]      = {"lwu",     OC_LOAD,   6,  'x', 'x', 0,   0,   1, 4},
  [RV_FLD]      = {"fld",     OC_LOAD,   3,  'f', 'x', 0,   0,   1, 8},
  [RV_SB]       = {"sb",      OC_STORE,  0,  0,   'x', 'x', 0,   1, 1},
  [RV_SH]       = {"sh",      OC_STORE,  1,  0,   'x', 'x', 0,   1, 2},
  [RV_SW]       = {"sw",      OC_STORE,  2,  0,   'x', 'x', 0,   1, 4},
  [RV_SD]       = {"sd",      OC_STORE,  3,  0,   'x', 'x', 0,   1, 8},
  [RV_FSD]      = {"fsd",     OC_STORE,  3,  0,   'x', 'f', 0,   1, 8},
  [RV_ADDI]     = {"addi",    OC_ALU,    F_ADD, 'x', 'x', 0, 0,  1, 0},
  [RV_SLTI]     = {"slti",    OC_ALU,    3,  'x', 'x', 0,   0,   1, 0},
  [RV_SLTIU]    = {"sltiu",   OC_ALU,    4,  'x', 'x', 0,   0,   1, 0},
  [RV_XORI]     = {"xori",    OC_ALU,    F_XOR, 'x', 'x', 0, 0,  1, 0},
  [RV_ORI]      = {"ori",     OC_ALU,    8,  'x', 'x', 0,   0,   1, 0},
  [RV_ANDI]     = {"andi",    OC_ALU,    9,  'x', 'x', 0,   0,   1, 0},
  [RV_SLLI]     = {"slli",    OC_ALU,    2,  'x', 'x', 0,   0,   1, 0},
  [RV_SRLI]     = {"srli",    OC_ALU,    6,  'x', 'x', 0,   0,   1, 0},
  [RV_SRAI]     = {"srai",    OC_ALU,    7,  'x', 'x', 0,   0,   1, 0},
  [RV_ADD]      = {"add",     OC_ALU,    F_ADD, 'x', 'x', 'x', 0, 0, 0},
  [RV_SUB]      = {"sub",     OC_ALU,    F_SUB, 'x', 'x', 'x', 0, 0, 0},
  [RV_SLL]      = {"sll",     OC_ALU,    2,  'x', 'x', 'x', 0,   0, 0},
  [RV_SLT]      = {"slt",     OC_ALU,    3,  'x', 'x', 'x', 0,   0, 0},
  [RV_SLTU]     = {"sltu",    OC_ALU,    4,  'x', 'x', 'x', 0,   0, 0},
  [RV_XOR]      = {"xor",     OC_ALU,    F_XOR, 'x', 'x', 'x', 0, 0, 0},
  [RV_SRL]      = {"srl",     OC_ALU,    6,  'x', 'x', 'x', 0,   0, 0},
  [RV_SRA]      = {"sra",     OC_ALU,    7,  'x', 'x', 'x', 0,   0, 0},
  [RV_OR]       = {"or",      OC_ALU,    8,  'x', 'x', 'x', 0,   0, 0},
  [RV_AND]      = {"and",     OC_ALU,    9,  'x', 'x', 'x', 0,   0, 0},
  [RV_ADDIW]    = {"addiw",   OC_ALU,    10, 'x', 'x', 0,   0,   1, 0},
  [RV_SLLIW]    = {"slliw",   OC_ALU,    12, 'x', 'x', 0,   0,   1, 0},
  [RV_SRLIW]    = {"srliw",   OC_ALU,    13, 'x', 'x', 0,   0,   1, 0},
  [RV_SRAIW]    = {"sraiw",   OC_ALU,    14, 'x', 'x', 0,   0,   1, 0},
  [RV_ADDW]     = {"addw",    OC_ALU,    10, 'x', 'x', 'x', 0,   0, 0},
  [RV_SUBW]     = {"subw",    OC_ALU,    11, 'x', 'x', 'x', 0,   0, 0},
  [RV_SLLW]     = {"sllw",    OC_ALU,    12, 'x', 'x', 'x', 0,   0, 0},
  [RV_SRLW]     = {"srlw",    OC_ALU,    13, 'x', 'x', 'x', 0,   0, 0},
  [RV_SRAW]     = {"sraw",    OC_ALU,    14, 'x', 'x', 'x', 0,   0, 0},
  [RV_MUL]      = {"mul",     OC_MUL,    0,  'x', 'x', 'x', 0,   0, 0},
  [RV_MULH]     = {"mulh",    OC_MUL,    1,  'x', 'x', 'x', 0,   0, 0},
  [RV_MULHSU]   = {"mulhsu",  OC_MUL,    2,  'x', 'x', 'x', 0,   0, 0},
  [RV_MULHU]    = {"mulhu",   OC_MUL,    3,  'x', 'x', 'x', 0,   0, 0},
  [RV_MULW]     = {"mulw",    OC_MUL,    4,  'x', 'x', 'x', 0,   0, 0},
  [RV_DIV]      = {"div",     OC_DIV,    0,  'x', 'x', 'x', 0,   0, 0},
  [RV_DIVU]     = {"divu",    OC_DIV,    1,  'x', 'x', 'x', 0,   0, 0},
  [RV_REM]      = {"rem",     OC_DIV,    2,  'x', 'x', 'x', 0,   0, 0},
  [RV_REMU]     = {"remu",    OC_DIV,    3,  'x', 'x', 'x', 0,   0, 0},
  [RV_DIVW]     = {"divw",    OC_DIV,    4,  'x', 'x', 'x', 0,   0, 0},
  [RV_DIVUW]    = {"divuw",   OC_DIV,    5,  'x', 'x', 'x', 0,   0, 0},
  [RV_REMW]     = {"remw",    OC_DIV,    6,  'x', 'x', 'x', 0,   0, 0},
  [RV_REMUW]    = {"remuw",   OC_DIV,    7,  'x', 'x', 'x', 0,   0, 0},
  [RV_FMADD]    = {"fmadd.d", OC_FPU,    37, 'f', 'f', 'f', 'f', 0, 0},
  [RV_FMSUB]    = {"fmsub.d", OC_FPU,    38, 'f', 'f', 'f', 'f', 0, 0},
  [RV_FNMSUB]   = {"fnmsub.d",OC_FPU,    39, 'f', 'f', 'f', 'f', 0, 0},
  [RV_FNMADD]   = {"fnmadd.d",OC_FPU,    42, 'f', 'f', 'f', 'f', 0, 0},
  [RV_FADD]     = {"fadd.d",  OC_FPU,    0,  'f', 'f', 'f', 0,   0, 0},
  [RV_FSUB]     = {"fsub.d",  OC_FPU,    1,  'f', 'f', 'f', 0,   0, 0},
  [RV_FMUL]     = {"fmul.d",  OC_FPU,    2,  'f', 'f', 'f', 0,   0, 0},
  [RV_FDIV]     = {"fdiv.d",  OC_FDIV,   0,  'f', 'f', 'f', 0,   0, 0},
  [RV_FSQRT]    = {"fsqrt.d", OC_FDIV,   1,  'f', 'f', 0,   0,   0, 0},
  [RV_FSGNJ]    = {"fsgnj.d", OC_FPU,    F_FSGNJ_D, 'f', 'f', 'f', 0, 0, 0},
  [RV_FSGNJN]   = {"fsgnjn.d",OC_FPU,    21, 'f', 'f', 'f', 0,   0, 0},
  [RV_FSGNJX]   = {"fsgnjx.d",OC_FPU,    22, 'f', 'f', 'f', 0,   0, 0},
  [RV_FMIN]     = {"fmin.d",  OC_FPU,    3,  'f', 'f', 'f', 0,   0, 0},
  [RV_FMAX]     = {"fmax.d",  OC_FPU,    4,  'f', 'f', 'f', 0,   0, 0},
  [RV_FEQ]      = {"feq.d",   OC_FPU,    23, 'x', 'f', 'f', 0,   0, 0},
  [RV_FLT]      = {"flt.d",   OC_FPU,    24, 'x', 'f', 'f', 0,   0, 0},
  [RV_FLE]      = {"fle.d",   OC_FPU,    25, 'x', 'f', 'f', 0,   0, 0},
  [RV_FCLASS]   = {"fclass.d",OC_FPU,    26, 'x', 'f', 0,   0,   0, 0},
  [RV_FCVT_W_D] = {"fcvt.w.d",  OC_FPU,  31, 'x', 'f', 0,   0,   0, 0},
  [RV_FCVT_WU_D]= {"fcvt.wu.d", OC_FPU,  32, 'x', 'f', 0,   0,   0, 0},
  [RV_FCVT_L_D] = {"fcvt.l.d",  OC_FPU,  29, 'x', 'f', 0,   0,   0, 0},
  [RV_FCVT_LU_D]= {"fcvt.lu.d", OC_FPU,  30, 'x', 'f', 0,   0,   0, 0},
  [RV_FCVT_D_W] = {"fcvt.d.w",  OC_FPU,  35, 'f', 'x', 0,   0,   0, 0},
  [RV_FCVT_D_WU]= {"fcvt.d.wu", OC_FPU,  36, 'f', 'x', 0,   0,   0, 0},
  [RV_FCVT_D_L] = {"fcvt.d.l",  OC_FPU,  33, 'f', 'x', 0,   0,   0, 0},
  [RV_FCVT_D_LU]= {"fcvt.d.lu", OC_FPU,  34, 'f', 'x', 0,   0,   0, 0},
  [RV_FMV_X_D]  = {"fmv.x.d", OC_FPU,    27, 'x', 'f', 0,   0,   0, 0},
  [RV_FMV_D_X]  = {"fmv.d.x", OC_FPU,    28, 'f', 'x', 0,   0,   0, 0},
  [RV_FENCE]    = {"fence",   OC_SYS,    1,  0,   0,   0,   0,   0, 0},
  [RV_ECALL]    = {"ecall",   OC_SYS,    0,  0,   0,   0,   0,   0, 0},
  [RV_EBREAK]   = {"ebreak",  OC_SYS,    2,  0,   0,   0,   0,   0, 0},

  // Atomics take function codes 42 to 63, clear of the codes the engine reads
  [RV_LR_W]      = {"lr.w",      OC_AMO, 42, 'x', 'x', 0,   0, 0, 4},
  [RV_LR_D]      = {"lr.d",      OC_AMO, 43, 'x', 'x', 0,   0, 0, 8},
  [RV_SC_W]      = {"sc.w",      OC_AMO, 44, 'x', 'x', 'x', 0, 0, 4},
  [RV_SC_D]      = {"sc.d",      OC_AMO, 45, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOSWAP_W] = {"amoswap.w", OC_AMO, 46, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOSWAP_D] = {"amoswap.d", OC_AMO, 47, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOADD_W]  = {"amoadd.w",  OC_AMO, 48, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOADD_D]  = {"amoadd.d",  OC_AMO, 49, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOXOR_W]  = {"amoxor.w",  OC_AMO, 50, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOXOR_D]  = {"amoxor.d",  OC_AMO, 51, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOAND_W]  = {"amoand.w",  OC_AMO, 52, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOAND_D]  = {"amoand.d",  OC_AMO, 53, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOOR_W]   = {"amoor.w",   OC_AMO, 54, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOOR_D]   = {"amoor.d",   OC_AMO, 55, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOMIN_W]  = {"amomin.w",  OC_AMO, 56, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOMIN_D]  = {"amomin.d",  OC_AMO, 57, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOMAX_W]  = {"amomax.w",  OC_AMO, 58, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOMAX_D]  = {"amomax.d",  OC_AMO, 59, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOMINU_W] = {"amominu.w", OC_AMO, 60, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOMINU_D] = {"amominu.d", OC_AMO, 61, 'x', 'x', 'x', 0, 0, 8},
  [RV_AMOMAXU_W] = {"amomaxu.w", OC_AMO, 62, 'x', 'x', 'x', 0, 0, 4},
  [RV_AMOMAXU_D] = {"amomaxu.d", OC_AMO, 63, 'x', 'x', 'x', 0, 0, 8},
};

const char *rv_name(enum rv_op op)
{
  return (op < RV_NUM_OPS) ? op_table[op].name : "?";
}

// =============================================================================
// Field helpers
// =============================================================================
static inline uint32_t bits(uint32_t v, int hi, int lo)
{
  return (v >> lo) & ((1u << (hi - lo + 1)) - 1u);
}

static inline int64_t sext(uint64_t v, int width)
{
  uint64_t m = 1ull << (width - 1);
  v &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return (int64_t)((v ^ m) - m);
}

// Fill register fields from the table once op, rd, rs1..3 indices are known.
// An x0 source reads as absent and an x0 destination writes nothing.
static void finish(rv_inst_t *inst, enum rv_op op, int rd, int rs1, int rs2, int rs3)
{
  const op_info_t *info = &op_table[op];
  int idx[3] = {rs1, rs2, rs3};
  char kind[3] = {info->rs1, info->rs2, info->rs3};

  inst->op = op;
  inst->cls = info->cls;
  inst->func = info->func;
  inst->use_imm = info->use_imm;
  inst->mem_bytes = info->mem_bytes;

  memset(&inst->rd, 0, sizeof inst->rd);
  if (info->rd == 'f' || (info->rd == 'x' && rd != 0)) {
    inst->rd.valid = 1;
    inst->rd.fp = (info->rd == 'f');
    inst->rd.idx = (uint8_t)rd;
  }

  for (int k = 0; k < 3; k++) {
    memset(&inst->rs[k], 0, sizeof inst->rs[k]);
    if (kind[k] == 'f' || (kind[k] == 'x' && idx[k] != 0)) {
      inst->rs[k].valid = 1;
      inst->rs[k].fp = (kind[k] == 'f');
      inst->rs[k].idx = (uint8_t)idx[k];
    }
  }
}

// =============================================================================
// 32-bit decode
// =============================================================================
static int decode32(uint32_t w, rv_inst_t *inst)
{
  uint32_t opc = bits(w, 6, 0);
  int rd = (int)bits(w, 11, 7);
  int rs1 = (int)bits(w, 19, 15);
  int rs2 = (int)bits(w, 24, 20);
  int rs3 = (int)bits(w, 31, 27);
  uint32_t f3 = bits(w, 14, 12);
  uint32_t f7 = bits(w, 31, 25);
  int64_t imm_i = sext(w >> 20, 12);
  int64_t imm_s = sext((bits(w, 31, 25) << 5) | bits(w, 11, 7), 12);
  int64_t imm_b = sext((bits(w, 31, 31) << 12) | (bits(w, 7, 7) << 11) |
                       (bits(w, 30, 25) << 5) | (bits(w, 11, 8) << 1), 13);
  int64_t imm_u = sext(w & 0xfffff000u, 32);
  int64_t imm_j = sext((bits(w, 31, 31) << 20) | (bits(w, 19, 12) << 12) |
                       (bits(w, 20, 20) << 11) | (bits(w, 30, 21) << 1), 21);
  enum rv_op op = RV_ILLEGAL;

  inst->rm = (int)f3;

  switch (opc) {
  case 0x37: op = RV_LUI;   inst->imm = imm_u; break;
  case 0x17: op = RV_AUIPC; inst->imm = imm_u; break;
  case 0x6f: op = RV_JAL;   inst->imm = imm_j; break;
  case 0x67: if (f3 == 0) { op = RV_JALR; inst->imm = imm_i; } break;

  case 0x63: {
    static const enum rv_op br[8] = {RV_BEQ, RV_BNE, RV_ILLEGAL, RV_ILLEGAL,
                                     RV_BLT, RV_BGE, RV_BLTU, RV_BGEU};
    op = br[f3];
    inst->imm = imm_b;
    break;
  }

  case 0x03: {
    static const enum rv_op ld[8] = {RV_LB, RV_LH, RV_LW, RV_LD,
                                     RV_LBU, RV_LHU, RV_LWU, RV_ILLEGAL};
    op = ld[f3];
    inst->imm = imm_i;
    break;
  }

  case 0x07: if (f3 == 3) { op = RV_FLD; inst->imm = imm_i; } break;

  case 0x23: {
    static const enum rv_op st[8] = {RV_SB, RV_SH, RV_SW, RV_SD,
                                     RV_ILLEGAL, RV_ILLEGAL, RV_ILLEGAL, RV_ILLEGAL};
    op = st[f3];
    inst->imm = imm_s;
    break;
  }

  case 0x27: if (f3 == 3) { op = RV_FSD; inst->imm = imm_s; } break;

  case 0x13:
    inst->imm = imm_i;
    switch (f3) {
    case 0: op = RV_ADDI; break;
    case 2: op = RV_SLTI; break;
    case 3: op = RV_SLTIU; break;
    case 4: op = RV_XORI; break;
    case 6: op = RV_ORI; break;
    case 7: op = RV_ANDI; break;
    case 1: if (bits(w, 31, 26) == 0) { op = RV_SLLI; inst->imm = bits(w, 25, 20); } break;
    case 5:
      if (bits(w, 31, 26) == 0x00) op = RV_SRLI;
      else if (bits(w, 31, 26) == 0x10) op = RV_SRAI;
      inst->imm = bits(w, 25, 20);
      break;
    }
    break;

  case 0x1b:
    inst->imm = imm_i;
    if (f3 == 0) op = RV_ADDIW;
    else if (f3 == 1 && f7 == 0) { op = RV_SLLIW; inst->imm = rs2; }
    else if (f3 == 5 && f7 == 0) { op = RV_SRLIW; inst->imm = rs2; }
    else if (f3 == 5 && f7 == 0x20) { op = RV_SRAIW; inst->imm = rs2; }
    break;

  case 0x33:
    inst->imm = 0;
    if (f7 == 0x00) {
      static const enum rv_op r[8] = {RV_ADD, RV_SLL, RV_SLT, RV_SLTU,
                                      RV_XOR, RV_SRL, RV_OR, RV_AND};
      op = r[f3];
    } else if (f7 == 0x20) {
      if (f3 == 0) op = RV_SUB;
      else if (f3 == 5) op = RV_SRA;
    } else if (f7 == 0x01) {
      static const enum rv_op m[8] = {RV_MUL, RV_MULH, RV_MULHSU, RV_MULHU,
                                      RV_DIV, RV_DIVU, RV_REM, RV_REMU};
      op = m[f3];
    }
    break;

  case 0x3b:
    inst->imm = 0;
    if (f7 == 0x00) {
      if (f3 == 0) op = RV_ADDW;
      else if (f3 == 1) op = RV_SLLW;
      else if (f3 == 5) op = RV_SRLW;
    } else if (f7 == 0x20) {
      if (f3 == 0) op = RV_SUBW;
      else if (f3 == 5) op = RV_SRAW;
    } else if (f7 == 0x01) {
      static const enum rv_op m[8] = {RV_MULW, RV_ILLEGAL, RV_ILLEGAL, RV_ILLEGAL,
                                      RV_DIVW, RV_DIVUW, RV_REMW, RV_REMUW};
      op = m[f3];
    }
    break;

  case 0x43: case 0x47: case 0x4b: case 0x4f:
    inst->imm = 0;
    if (bits(w, 26, 25) == 1) {
      op = (opc == 0x43) ? RV_FMADD : (opc == 0x47) ? RV_FMSUB :
           (opc == 0x4b) ? RV_FNMSUB : RV_FNMADD;
    }
    break;

  case 0x53:
    inst->imm = 0;
    switch (f7) {
    case 0x01: op = RV_FADD; break;
    case 0x05: op = RV_FSUB; break;
    case 0x09: op = RV_FMUL; break;
    case 0x0d: op = RV_FDIV; break;
    case 0x2d: if (rs2 == 0) op = RV_FSQRT; break;
    case 0x11: op = (f3 == 0) ? RV_FSGNJ : (f3 == 1) ? RV_FSGNJN :
                    (f3 == 2) ? RV_FSGNJX : RV_ILLEGAL; break;
    case 0x15: op = (f3 == 0) ? RV_FMIN : (f3 == 1) ? RV_FMAX : RV_ILLEGAL; break;
    case 0x51: op = (f3 == 2) ? RV_FEQ : (f3 == 1) ? RV_FLT :
                    (f3 == 0) ? RV_FLE : RV_ILLEGAL; break;
    case 0x61: op = (rs2 == 0) ? RV_FCVT_W_D : (rs2 == 1) ? RV_FCVT_WU_D :
                    (rs2 == 2) ? RV_FCVT_L_D : (rs2 == 3) ? RV_FCVT_LU_D : RV_ILLEGAL; break;
    case 0x69: op = (rs2 == 0) ? RV_FCVT_D_W : (rs2 == 1) ? RV_FCVT_D_WU :
                    (rs2 == 2) ? RV_FCVT_D_L : (rs2 == 3) ? RV_FCVT_D_LU : RV_ILLEGAL; break;
    case 0x71: op = (f3 == 0 && rs2 == 0) ? RV_FMV_X_D :
                    (f3 == 1 && rs2 == 0) ? RV_FCLASS : RV_ILLEGAL; break;
    case 0x79: if (f3 == 0 && rs2 == 0) op = RV_FMV_D_X; break;
    }
    break;

  case 0x0f: if (f3 == 0) op = RV_FENCE; inst->imm = 0; break;

  case 0x2f: {
    static const enum rv_op amo_w[32] = {
      [0x00] = RV_AMOADD_W, [0x01] = RV_AMOSWAP_W, [0x02] = RV_LR_W, [0x03] = RV_SC_W,
      [0x04] = RV_AMOXOR_W, [0x08] = RV_AMOOR_W, [0x0c] = RV_AMOAND_W, [0x10] = RV_AMOMIN_W,
      [0x14] = RV_AMOMAX_W, [0x18] = RV_AMOMINU_W, [0x1c] = RV_AMOMAXU_W};
    static const enum rv_op amo_d[32] = {
      [0x00] = RV_AMOADD_D, [0x01] = RV_AMOSWAP_D, [0x02] = RV_LR_D, [0x03] = RV_SC_D,
      [0x04] = RV_AMOXOR_D, [0x08] = RV_AMOOR_D, [0x0c] = RV_AMOAND_D, [0x10] = RV_AMOMIN_D,
      [0x14] = RV_AMOMAX_D, [0x18] = RV_AMOMINU_D, [0x1c] = RV_AMOMAXU_D};
    uint32_t f5 = bits(w, 31, 27);
    inst->imm = 0;
    if (f3 == 2) op = amo_w[f5];
    else if (f3 == 3) op = amo_d[f5];
    if ((op == RV_LR_W || op == RV_LR_D) && rs2 != 0) op = RV_ILLEGAL;
    // RV_ILLEGAL is zero, so the holes of the tables decode as illegal
    break;
  }
  case 0x73:
    inst->imm = 0;
    if (w == 0x00000073u) op = RV_ECALL;
    else if (w == 0x00100073u) op = RV_EBREAK;
    break;
  }

  if (op == RV_ILLEGAL)
    return -1;
  finish(inst, op, rd, rs1, rs2, rs3);
  return 0;
}

// =============================================================================
// Compressed decode
// =============================================================================
// c.mv becomes addi rd, rs, 0, the move form the rename stage recognises.
static int decode16(uint32_t h, rv_inst_t *inst)
{
  uint32_t quad = bits(h, 1, 0);
  uint32_t f3 = bits(h, 15, 13);
  int rd = (int)bits(h, 11, 7);
  int rs2 = (int)bits(h, 6, 2);
  int rdp = (int)bits(h, 4, 2) + 8;
  int rs1p = (int)bits(h, 9, 7) + 8;
  int64_t imm6 = sext((bits(h, 12, 12) << 5) | bits(h, 6, 2), 6);
  uint32_t uimm_d = (bits(h, 12, 10) << 3) | (bits(h, 6, 5) << 6);
  uint32_t uimm_w = (bits(h, 12, 10) << 3) | (bits(h, 6, 6) << 2) | (bits(h, 5, 5) << 6);

  inst->rm = 7;

  if (quad == 0) {
    switch (f3) {
    case 0: {
      uint32_t nz = (bits(h, 12, 11) << 4) | (bits(h, 10, 7) << 6) |
                    (bits(h, 6, 6) << 2) | (bits(h, 5, 5) << 3);
      if (nz == 0) return -1;
      inst->imm = nz;
      finish(inst, RV_ADDI, rdp, 2, 0, 0);
      return 0;
    }
    case 1: inst->imm = uimm_d; finish(inst, RV_FLD, rdp, rs1p, 0, 0); return 0;
    case 2: inst->imm = uimm_w; finish(inst, RV_LW, rdp, rs1p, 0, 0); return 0;
    case 3: inst->imm = uimm_d; finish(inst, RV_LD, rdp, rs1p, 0, 0); return 0;
    case 5: inst->imm = uimm_d; finish(inst, RV_FSD, 0, rs1p, rdp, 0); return 0;
    case 6: inst->imm = uimm_w; finish(inst, RV_SW, 0, rs1p, rdp, 0); return 0;
    case 7: inst->imm = uimm_d; finish(inst, RV_SD, 0, rs1p, rdp, 0); return 0;
    default: return -1;
    }
  }

  if (quad == 1) {
    switch (f3) {
    case 0: inst->imm = imm6; finish(inst, RV_ADDI, rd, rd, 0, 0); return 0;
    case 1: if (rd == 0) return -1; inst->imm = imm6; finish(inst, RV_ADDIW, rd, rd, 0, 0); return 0;
    case 2: inst->imm = imm6; finish(inst, RV_ADDI, rd, 0, 0, 0); return 0;
    case 3:
      if (rd == 2) {
        int64_t nz = sext((bits(h, 12, 12) << 9) | (bits(h, 6, 6) << 4) | (bits(h, 5, 5) << 6) |
                          (bits(h, 4, 3) << 7) | (bits(h, 2, 2) << 5), 10);
        if (nz == 0) return -1;
        inst->imm = nz;
        finish(inst, RV_ADDI, 2, 2, 0, 0);
      } else {
        if (imm6 == 0) return -1;
        inst->imm = imm6 << 12;
        finish(inst, RV_LUI, rd, 0, 0, 0);
      }
      return 0;
    case 4: {
      uint32_t f2 = bits(h, 11, 10);
      int64_t shamt = (bits(h, 12, 12) << 5) | bits(h, 6, 2);
      if (f2 == 0) { inst->imm = shamt; finish(inst, RV_SRLI, rs1p, rs1p, 0, 0); return 0; }
      if (f2 == 1) { inst->imm = shamt; finish(inst, RV_SRAI, rs1p, rs1p, 0, 0); return 0; }
      if (f2 == 2) { inst->imm = imm6; finish(inst, RV_ANDI, rs1p, rs1p, 0, 0); return 0; }
      static const enum rv_op a[8] = {RV_SUB, RV_XOR, RV_OR, RV_AND,
                                      RV_SUBW, RV_ADDW, RV_ILLEGAL, RV_ILLEGAL};
      enum rv_op op = a[(bits(h, 12, 12) << 2) | bits(h, 6, 5)];
      if (op == RV_ILLEGAL) return -1;
      inst->imm = 0;
      finish(inst, op, rs1p, rs1p, rdp, 0);
      return 0;
    }
    case 5:
      inst->imm = sext((bits(h, 12, 12) << 11) | (bits(h, 11, 11) << 4) | (bits(h, 10, 9) << 8) |
                       (bits(h, 8, 8) << 10) | (bits(h, 7, 7) << 6) | (bits(h, 6, 6) << 7) |
                       (bits(h, 5, 3) << 1) | (bits(h, 2, 2) << 5), 12);
      finish(inst, RV_JAL, 0, 0, 0, 0);
      return 0;
    case 6: case 7:
      inst->imm = sext((bits(h, 12, 12) << 8) | (bits(h, 11, 10) << 3) | (bits(h, 6, 5) << 6) |
                       (bits(h, 4, 3) << 1) | (bits(h, 2, 2) << 5), 9);
      finish(inst, f3 == 6 ? RV_BEQ : RV_BNE, 0, rs1p, 0, 0);
      return 0;
    }
  }

  if (quad == 2) {
    uint32_t sp_d = (bits(h, 12, 12) << 5) | (bits(h, 6, 5) << 3) | (bits(h, 4, 2) << 6);
    uint32_t sp_w = (bits(h, 12, 12) << 5) | (bits(h, 6, 4) << 2) | (bits(h, 3, 2) << 6);
    uint32_t ss_d = (bits(h, 12, 10) << 3) | (bits(h, 9, 7) << 6);
    uint32_t ss_w = (bits(h, 12, 9) << 2) | (bits(h, 8, 7) << 6);
    switch (f3) {
    case 0: inst->imm = (bits(h, 12, 12) << 5) | bits(h, 6, 2); finish(inst, RV_SLLI, rd, rd, 0, 0); return 0;
    case 1: inst->imm = sp_d; finish(inst, RV_FLD, rd, 2, 0, 0); return 0;
    case 2: if (rd == 0) return -1; inst->imm = sp_w; finish(inst, RV_LW, rd, 2, 0, 0); return 0;
    case 3: if (rd == 0) return -1; inst->imm = sp_d; finish(inst, RV_LD, rd, 2, 0, 0); return 0;
    case 4:
      inst->imm = 0;
      if (bits(h, 12, 12) == 0) {
        if (rs2 == 0) { if (rd == 0) return -1; finish(inst, RV_JALR, 0, rd, 0, 0); }
        else finish(inst, RV_ADDI, rd, rs2, 0, 0);
      } else {
        if (rd == 0 && rs2 == 0) finish(inst, RV_EBREAK, 0, 0, 0, 0);
        else if (rs2 == 0) finish(inst, RV_JALR, 1, rd, 0, 0);
        else finish(inst, RV_ADD, rd, rd, rs2, 0);
      }
      return 0;
    case 5: inst->imm = ss_d; finish(inst, RV_FSD, 0, 2, rs2, 0); return 0;
    case 6: inst->imm = ss_w; finish(inst, RV_SW, 0, 2, rs2, 0); return 0;
    case 7: inst->imm = ss_d; finish(inst, RV_SD, 0, 2, rs2, 0); return 0;
    }
  }
  return -1;
}

int rv_decode(uint32_t raw, rv_inst_t *inst)
{
  memset(inst, 0, sizeof *inst);
  inst->raw = raw;
  if ((raw & 3u) == 3u) {
    inst->len = 4;
    return decode32(raw, inst);
  }
  inst->raw = raw & 0xffffu;
  inst->len = 2;
  return decode16(raw & 0xffffu, inst);
}

// =============================================================================
// Execute
// =============================================================================
static inline double as_double(uint64_t v) { double d; memcpy(&d, &v, 8); return d; }
static inline uint64_t as_bits(double d) { uint64_t v; memcpy(&v, &d, 8); return v; }

#define CANON_NAN 0x7ff8000000000000ull

static int is_snan(uint64_t v)
{
  return ((v >> 52) & 0x7ff) == 0x7ff && (v & 0x000fffffffffffffull) && !(v & (1ull << 51));
}

static uint32_t host_flags(void)
{
  int e = fetestexcept(FE_ALL_EXCEPT);
  return ((e & FE_INEXACT) ? 1u : 0u) | ((e & FE_UNDERFLOW) ? 2u : 0u) |
         ((e & FE_OVERFLOW) ? 4u : 0u) | ((e & FE_DIVBYZERO) ? 8u : 0u) |
         ((e & FE_INVALID) ? 16u : 0u);
}

static int host_round(int rm)
{
  switch (rm) {
  case 1:  return FE_TOWARDZERO;
  case 2:  return FE_DOWNWARD;
  case 3:  return FE_UPWARD;
  default: return FE_TONEAREST;
  }
}

static uint64_t canon(uint64_t v)
{
  double d = as_double(v);
  return isnan(d) ? CANON_NAN : v;
}

// Float to integer with RISC-V saturation: NaN and positive overflow give
// the largest value, negative overflow the smallest.
static uint64_t fp_to_int(double d, int width, int is_signed, int rm, uint32_t *flags)
{
  double r;
  int saved = fegetround();
  fesetround(host_round(rm));
  r = nearbyint(d);
  fesetround(saved);

  if (isnan(d)) {
    *flags |= 16;
    if (is_signed) return (width == 32) ? (uint64_t)(int64_t)INT32_MAX : (uint64_t)INT64_MAX;
    return (width == 32) ? (uint64_t)(int64_t)(int32_t)UINT32_MAX : UINT64_MAX;
  }

  if (is_signed) {
    double lo = (width == 32) ? -2147483648.0 : -9223372036854775808.0;
    double hi = (width == 32) ? 2147483648.0 : 9223372036854775808.0;
    if (r < lo) { *flags |= 16; return (width == 32) ? (uint64_t)(int64_t)INT32_MIN : (uint64_t)INT64_MIN; }
    if (r >= hi) { *flags |= 16; return (width == 32) ? (uint64_t)(int64_t)INT32_MAX : (uint64_t)INT64_MAX; }
    if (r != d) *flags |= 1;
    return (width == 32) ? (uint64_t)(int64_t)(int32_t)r : (uint64_t)(int64_t)r;
  }

  double hi = (width == 32) ? 4294967296.0 : 18446744073709551616.0;
  if (r < 0.0 && r != 0.0) { *flags |= 16; return 0; }
  if (r >= hi) { *flags |= 16; return (width == 32) ? (uint64_t)(int64_t)(int32_t)UINT32_MAX : UINT64_MAX; }
  if (r != d) *flags |= 1;
  return (width == 32) ? (uint64_t)(int64_t)(int32_t)(uint32_t)r : (uint64_t)r;
}

static uint64_t fclass(uint64_t v)
{
  double d = as_double(v);
  int neg = (int)(v >> 63);
  switch (fpclassify(d)) {
  case FP_INFINITE:  return neg ? 1u << 0 : 1u << 7;
  case FP_NORMAL:    return neg ? 1u << 1 : 1u << 6;
  case FP_SUBNORMAL: return neg ? 1u << 2 : 1u << 5;
  case FP_ZERO:      return neg ? 1u << 3 : 1u << 4;
  default:           return is_snan(v) ? 1u << 8 : 1u << 9;
  }
}

static uint64_t fminmax(uint64_t a, uint64_t b, int want_max, uint32_t *flags)
{
  double x = as_double(a);
  double y = as_double(b);
  if (is_snan(a) || is_snan(b)) *flags |= 16;
  if (isnan(x) && isnan(y)) return CANON_NAN;
  if (isnan(x)) return b;
  if (isnan(y)) return a;
  if (x == y) {
    // -0.0 is below +0.0 here
    if (want_max) return ((a >> 63) && (b >> 63)) ? a : ((a >> 63) ? b : a);
    return ((a >> 63) || !(b >> 63)) ? a : b;
  }
  return ((x > y) == want_max) ? a : b;
}

uint64_t rv_load_extend(const rv_inst_t *inst, uint64_t d)
{
  switch (inst->op) {
  case RV_LB:  return (uint64_t)sext(d, 8);
  case RV_LH:  return (uint64_t)sext(d, 16);
  case RV_LW:  return (uint64_t)sext(d, 32);
  case RV_LBU: return d & 0xffu;
  case RV_LHU: return d & 0xffffu;
  case RV_LWU: return d & 0xffffffffu;
  case RV_LR_W: case RV_AMOSWAP_W: case RV_AMOADD_W: case RV_AMOXOR_W: case RV_AMOAND_W:
  case RV_AMOOR_W: case RV_AMOMIN_W: case RV_AMOMAX_W: case RV_AMOMINU_W: case RV_AMOMAXU_W:
    return (uint64_t)sext(d, 32);
  default:     return d;
  }
}

static uint64_t fp_op(const rv_inst_t *inst, const uint64_t s[3], uint32_t *flags)
{
  double a = as_double(s[0]);
  double b = as_double(s[1]);
  double c = as_double(s[2]);
  double r = 0.0;
  int saved = fegetround();

  fesetround(host_round(inst->rm));
  feclearexcept(FE_ALL_EXCEPT);
  switch (inst->op) {
  case RV_FADD:    r = a + b; break;
  case RV_FSUB:    r = a - b; break;
  case RV_FMUL:    r = a * b; break;
  case RV_FDIV:    r = a / b; break;
  case RV_FSQRT:   r = sqrt(a); break;
  case RV_FMADD:   r = fma(a, b, c); break;
  case RV_FMSUB:   r = fma(a, b, -c); break;
  case RV_FNMSUB:  r = fma(-a, b, c); break;
  case RV_FNMADD:  r = fma(-a, b, -c); break;
  case RV_FCVT_D_W:  r = (double)(int32_t)s[0]; break;
  case RV_FCVT_D_WU: r = (double)(uint32_t)s[0]; break;
  case RV_FCVT_D_L:  r = (double)(int64_t)s[0]; break;
  case RV_FCVT_D_LU: r = (double)s[0]; break;
  default: break;
  }
  *flags |= host_flags();
  fesetround(saved);
  return canon(as_bits(r));
}

void rv_execute(const rv_inst_t *inst, uint64_t pc, const uint64_t src[3],
                uint64_t load_data, rv_result_t *res)
{
  uint64_t a = src[0];
  uint64_t b = inst->use_imm ? (uint64_t)inst->imm : src[1];
  uint64_t imm = (uint64_t)inst->imm;
  uint32_t flags = 0;
  uint64_t v = 0;

  memset(res, 0, sizeof *res);
  res->next_pc = pc + (uint64_t)inst->len;

  switch (inst->op) {
  case RV_LUI:   v = imm; break;
  case RV_AUIPC: v = pc + imm; break;
  case RV_JAL:   v = pc + inst->len; res->next_pc = pc + imm; res->taken = 1; break;
  case RV_JALR:  v = pc + inst->len; res->next_pc = (a + imm) & ~1ull; res->taken = 1; break;

  case RV_BEQ:  res->taken = (a == src[1]); break;
  case RV_BNE:  res->taken = (a != src[1]); break;
  case RV_BLT:  res->taken = ((int64_t)a < (int64_t)src[1]); break;
  case RV_BGE:  res->taken = ((int64_t)a >= (int64_t)src[1]); break;
  case RV_BLTU: res->taken = (a < src[1]); break;
  case RV_BGEU: res->taken = (a >= src[1]); break;

  case RV_LB: case RV_LH: case RV_LW: case RV_LD:
  case RV_LBU: case RV_LHU: case RV_LWU: case RV_FLD:
    res->addr = a + imm;
    v = rv_load_extend(inst, load_data);
    break;

  case RV_SB: case RV_SH: case RV_SW: case RV_SD: case RV_FSD:
    res->addr = a + imm;
    res->store_data = (inst->mem_bytes == 8) ? src[1] :
                      (src[1] & ((1ull << (8 * inst->mem_bytes)) - 1));
    break;

  case RV_ADDI: case RV_ADD:   v = a + b; break;
  case RV_SUB:                 v = a - b; break;
  case RV_SLTI: case RV_SLT:   v = ((int64_t)a < (int64_t)b); break;
  case RV_SLTIU: case RV_SLTU: v = (a < b); break;
  case RV_XORI: case RV_XOR:   v = a ^ b; break;
  case RV_ORI: case RV_OR:     v = a | b; break;
  case RV_ANDI: case RV_AND:   v = a & b; break;
  case RV_SLLI: case RV_SLL:   v = a << (b & 63); break;
  case RV_SRLI: case RV_SRL:   v = a >> (b & 63); break;
  case RV_SRAI: case RV_SRA:   v = (uint64_t)((int64_t)a >> (b & 63)); break;
  case RV_ADDIW: case RV_ADDW: v = (uint64_t)sext(a + b, 32); break;
  case RV_SUBW:                v = (uint64_t)sext(a - b, 32); break;
  case RV_SLLIW: case RV_SLLW: v = (uint64_t)sext((uint32_t)a << (b & 31), 32); break;
  case RV_SRLIW: case RV_SRLW: v = (uint64_t)sext((uint32_t)a >> (b & 31), 32); break;
  case RV_SRAIW: case RV_SRAW: v = (uint64_t)(int64_t)((int32_t)a >> (b & 31)); break;

  case RV_MUL:    v = a * b; break;
  case RV_MULH:   v = (uint64_t)(((__int128)(int64_t)a * (__int128)(int64_t)b) >> 64); break;
  case RV_MULHSU: v = (uint64_t)(((__int128)(int64_t)a * (unsigned __int128)b) >> 64); break;
  case RV_MULHU:  v = (uint64_t)(((unsigned __int128)a * (unsigned __int128)b) >> 64); break;
  case RV_MULW:   v = (uint64_t)sext(a * b, 32); break;

  case RV_DIV:
    if (b == 0) v = ~0ull;
    else if ((int64_t)a == INT64_MIN && (int64_t)b == -1) v = a;
    else v = (uint64_t)((int64_t)a / (int64_t)b);
    break;
  case RV_DIVU: v = b ? a / b : ~0ull; break;
  case RV_REM:
    if (b == 0) v = a;
    else if ((int64_t)a == INT64_MIN && (int64_t)b == -1) v = 0;
    else v = (uint64_t)((int64_t)a % (int64_t)b);
    break;
  case RV_REMU: v = b ? a % b : a; break;
  case RV_DIVW: {
    int32_t x = (int32_t)a, y = (int32_t)b;
    if (y == 0) v = ~0ull;
    else if (x == INT32_MIN && y == -1) v = (uint64_t)(int64_t)x;
    else v = (uint64_t)(int64_t)(x / y);
    break;
  }
  case RV_DIVUW: v = (uint32_t)b ? (uint64_t)sext((uint32_t)a / (uint32_t)b, 32) : ~0ull; break;
  case RV_REMW: {
    int32_t x = (int32_t)a, y = (int32_t)b;
    if (y == 0) v = (uint64_t)(int64_t)x;
    else if (x == INT32_MIN && y == -1) v = 0;
    else v = (uint64_t)(int64_t)(x % y);
    break;
  }
  case RV_REMUW: v = (uint32_t)b ? (uint64_t)sext((uint32_t)a % (uint32_t)b, 32) : (uint64_t)sext(a, 32); break;

  case RV_FADD: case RV_FSUB: case RV_FMUL: case RV_FDIV: case RV_FSQRT:
  case RV_FMADD: case RV_FMSUB: case RV_FNMSUB: case RV_FNMADD:
  case RV_FCVT_D_W: case RV_FCVT_D_WU: case RV_FCVT_D_L: case RV_FCVT_D_LU:
    v = fp_op(inst, src, &flags);
    break;

  case RV_FSGNJ:  v = (a & ~(1ull << 63)) | (src[1] & (1ull << 63)); break;
  case RV_FSGNJN: v = (a & ~(1ull << 63)) | (~src[1] & (1ull << 63)); break;
  case RV_FSGNJX: v = a ^ (src[1] & (1ull << 63)); break;
  case RV_FMIN:   v = fminmax(a, src[1], 0, &flags); break;
  case RV_FMAX:   v = fminmax(a, src[1], 1, &flags); break;

  case RV_FEQ:
    if (is_snan(a) || is_snan(src[1])) flags |= 16;
    v = (as_double(a) == as_double(src[1]));
    break;
  case RV_FLT: case RV_FLE:
    if (isnan(as_double(a)) || isnan(as_double(src[1]))) flags |= 16;
    v = (inst->op == RV_FLT) ? (as_double(a) < as_double(src[1])) : (as_double(a) <= as_double(src[1]));
    break;
  case RV_FCLASS: v = fclass(a); break;

  case RV_FCVT_W_D:  v = fp_to_int(as_double(a), 32, 1, inst->rm, &flags); break;
  case RV_FCVT_WU_D: v = fp_to_int(as_double(a), 32, 0, inst->rm, &flags); break;
  case RV_FCVT_L_D:  v = fp_to_int(as_double(a), 64, 1, inst->rm, &flags); break;
  case RV_FCVT_LU_D: v = fp_to_int(as_double(a), 64, 0, inst->rm, &flags); break;

  case RV_FMV_X_D: v = a; break;
  case RV_FMV_D_X: v = a; break;

  // The memory system computes an atomic, so the engine sees only the old
  // value, or for a store-conditional its success code, as the load data.
  // The data half carries the second source as it was read.
  case RV_LR_W: case RV_LR_D:
  case RV_SC_W: case RV_SC_D:
  case RV_AMOSWAP_W: case RV_AMOADD_W: case RV_AMOXOR_W: case RV_AMOAND_W: case RV_AMOOR_W:
  case RV_AMOMIN_W: case RV_AMOMAX_W: case RV_AMOMINU_W: case RV_AMOMAXU_W:
  case RV_AMOSWAP_D: case RV_AMOADD_D: case RV_AMOXOR_D: case RV_AMOAND_D: case RV_AMOOR_D:
  case RV_AMOMIN_D: case RV_AMOMAX_D: case RV_AMOMINU_D: case RV_AMOMAXU_D:
    res->addr = a;
    v = rv_load_extend(inst, load_data);
    if (inst->rs[1].valid)
      res->store_data = (inst->mem_bytes == 8) ? src[1] : (src[1] & 0xffffffffull);
    break;

  default: break;
  }

  if (inst->cls == OC_BRANCH && inst->op != RV_JAL && inst->op != RV_JALR && res->taken)
    res->next_pc = pc + imm;
  res->value = v;
  res->fflags = flags;
}
