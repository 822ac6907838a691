// =============================================================================
// sf_model.h : transaction-level reference model shared types
// =============================================================================

#ifndef SF_MODEL_H
#define SF_MODEL_H

#include <stdint.h>

#include "sf_rv.h"

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
#define SFM_MAX_THREADS  4
#define SFM_MAX_WIDTH    6
#define SFM_MAX_PORTS    10
#define SFM_SEQ_SPACE    1024
#define SFM_MAX_PREGS    512
#define SFM_RECORDS      4096

// Completion parts of an op: the whole op, or the address and data halves
// of a main build store
#define PART_MAIN        0
#define PART_DATA        1

// Exception plan of a committed-path instruction
#define EXC_UNDECIDED    0
#define EXC_PLANTED      1
#define EXC_NONE         2

#define CAUSE_REFETCH    31

typedef struct {
  uint64_t  pc;
  uint32_t  raw;
  int       has_dst;
  int       dst_fp;
  int       dst_idx;
  uint64_t  value;
  int       has_addr;
  uint64_t  addr;
  int       has_sdata;
  uint64_t  sdata;
  uint32_t  fflags;
  rv_inst_t inst;
} trace_rec_t;

// One op handed to the engine, indexed by its sequence number
typedef struct {
  int       valid;
  int       trace_idx;          // -1 on a wrong path
  int       resume_idx;         // trace index the committed path resumes at
  rv_inst_t inst;
  uint64_t  pc;
  uint8_t   br_tag;
  int       wrong_follow;       // the ops after this branch are a wrong path
  int       planted_mispredict;
  int       exc_cause;          // -1 when none is planted
  int       issues[2];
  int       cancels[2];
  int       completed[2];
  int       excepted;
  int       exc_reported_cause;
  int       dst_seen;
  int       dst_tag;
  int       addr_seen;
  uint64_t  addr;
  int       sdata_seen;
  uint64_t  sdata;
  uint32_t  fflags;
  int       before_mispredict;  // older than a branch that mispredicted on its checkpoint
  int       ckpt_seen;          // a packet of the branch carried a checkpoint
  int       ckpt_counted;       // the branch's first packet was counted
  long long branch_uid;         // branch number for the fallback count, 0 for none
  long      issued_at[2];       // cycle of the latest packet of each part
  int       filled;             // a packet filled the op's load or store slot
} sent_t;

// One execution of a packet
typedef struct {
  int       used;
  int       tid;
  uint32_t  seq;
  int       part;
  int       port;
  int       cls;
  int       dst_valid;
  int       dst_fp;
  int       dst_preg;
  uint64_t  value;
  uint32_t  fflags;
  int       exc_cause;
  int       latency;
  int       replay;
  int       mispredict;
  uint64_t  next_pc;
} record_t;

#endif
