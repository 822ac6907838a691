// =============================================================================
// sf_rv.h : RV64GC decode and execute for the testbench models
// =============================================================================

#ifndef SF_RV_H
#define SF_RV_H

#include <stdint.h>

// -----------------------------------------------------------------------------
// Instructions
// -----------------------------------------------------------------------------
enum rv_op {
  RV_ILLEGAL,
  RV_LUI, RV_AUIPC, RV_JAL, RV_JALR,
  RV_BEQ, RV_BNE, RV_BLT, RV_BGE, RV_BLTU, RV_BGEU,
  RV_LB, RV_LH, RV_LW, RV_LD, RV_LBU, RV_LHU, RV_LWU, RV_FLD,
  RV_SB, RV_SH, RV_SW, RV_SD, RV_FSD,
  RV_ADDI, RV_SLTI, RV_SLTIU, RV_XORI, RV_ORI, RV_ANDI, RV_SLLI, RV_SRLI, RV_SRAI,
  RV_ADD, RV_SUB, RV_SLL, RV_SLT, RV_SLTU, RV_XOR, RV_SRL, RV_SRA, RV_OR, RV_AND,
  RV_ADDIW, RV_SLLIW, RV_SRLIW, RV_SRAIW, RV_ADDW, RV_SUBW, RV_SLLW, RV_SRLW, RV_SRAW,
  RV_MUL, RV_MULH, RV_MULHSU, RV_MULHU, RV_MULW,
  RV_DIV, RV_DIVU, RV_REM, RV_REMU, RV_DIVW, RV_DIVUW, RV_REMW, RV_REMUW,
  RV_FMADD, RV_FMSUB, RV_FNMSUB, RV_FNMADD,
  RV_FADD, RV_FSUB, RV_FMUL, RV_FDIV, RV_FSQRT,
  RV_FSGNJ, RV_FSGNJN, RV_FSGNJX, RV_FMIN, RV_FMAX, RV_FEQ, RV_FLT, RV_FLE, RV_FCLASS,
  RV_FCVT_W_D, RV_FCVT_WU_D, RV_FCVT_L_D, RV_FCVT_LU_D,
  RV_FCVT_D_W, RV_FCVT_D_WU, RV_FCVT_D_L, RV_FCVT_D_LU,
  RV_FMV_X_D, RV_FMV_D_X,
  RV_FENCE, RV_ECALL, RV_EBREAK,
  RV_LR_W, RV_SC_W, RV_AMOSWAP_W, RV_AMOADD_W, RV_AMOXOR_W, RV_AMOAND_W, RV_AMOOR_W,
  RV_AMOMIN_W, RV_AMOMAX_W, RV_AMOMINU_W, RV_AMOMAXU_W,
  RV_LR_D, RV_SC_D, RV_AMOSWAP_D, RV_AMOADD_D, RV_AMOXOR_D, RV_AMOAND_D, RV_AMOOR_D,
  RV_AMOMIN_D, RV_AMOMAX_D, RV_AMOMINU_D, RV_AMOMAXU_D,
  RV_NUM_OPS
};

// Op classes and the function codes the engine interprets, as in sf_pkg
enum {
  OC_ALU = 0, OC_BRANCH = 1, OC_MUL = 2, OC_DIV = 3, OC_LOAD = 4, OC_STA = 5,
  OC_STD = 6, OC_AMO = 7, OC_FPU = 8, OC_FDIV = 9, OC_SYS = 10, OC_STORE = 11
};

enum {
  F_ADD = 0, F_SUB = 1, F_XOR = 5, F_FSGNJ_D = 20, F_JAL = 40, F_JALR = 41
};

typedef struct {
  uint8_t valid;
  uint8_t fp;
  uint8_t idx;
} rv_reg_t;

typedef struct {
  enum rv_op op;
  uint32_t   raw;
  int        len;
  rv_reg_t   rd;
  rv_reg_t   rs[3];
  int64_t    imm;
  int        rm;
  int        cls;
  int        func;
  int        use_imm;
  int        mem_bytes;
} rv_inst_t;

// -----------------------------------------------------------------------------
// Decode and execute
// -----------------------------------------------------------------------------
int rv_decode(uint32_t raw, rv_inst_t *inst);
const char *rv_name(enum rv_op op);

typedef struct {
  uint64_t value;
  uint64_t next_pc;
  uint64_t addr;
  uint64_t store_data;
  uint32_t fflags;
  int      taken;
} rv_result_t;

void rv_execute(const rv_inst_t *inst, uint64_t pc, const uint64_t src[3],
                uint64_t load_data, rv_result_t *result);
uint64_t rv_load_extend(const rv_inst_t *inst, uint64_t raw_data);

// An atomic reads and writes memory, so it counts as both
static inline int rv_is_atomic(const rv_inst_t *i) { return i->cls == OC_AMO; }
static inline int rv_is_load(const rv_inst_t *i)  { return i->cls == OC_LOAD || i->cls == OC_AMO; }
static inline int rv_is_store(const rv_inst_t *i) { return i->cls == OC_STORE || i->cls == OC_AMO; }
static inline int rv_is_divide(const rv_inst_t *i) { return i->cls == OC_DIV || i->cls == OC_FDIV; }

#endif
