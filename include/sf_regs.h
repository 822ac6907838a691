/* =============================================================================
 * sf_regs.h : engine configuration register map
 * ============================================================================= */

#ifndef SF_REGS_H
#define SF_REGS_H

/* -----------------------------------------------------------------------------
 * Build sizes, define SF_EDGE_BUILD for the edge build
 * ----------------------------------------------------------------------------- */
#ifdef SF_EDGE_BUILD
#define SF_NUM_THREADS        2u
#define SF_WIDTH              4u
#define SF_CKPTS              16u
#define SF_NUM_PORTS          7u
#define SF_NUM_QUEUES         4u
#define SF_ROB_SEGS           24u
#define SF_INT_PREGS          192u
#define SF_FP_PREGS           160u
#define SF_INT_SPEC_POOL      129u
#define SF_FP_SPEC_POOL       95u
#define SF_LD_CREDITS         32u
#define SF_ST_CREDITS         24u
#define SF_VERSION_RESET      0x01071042u
#define SF_WEIGHT_RESET       0x00000011u
#define SF_FENCEABLE_PORTS    0x00000016u
#define SF_FENCE_PAIR         0x00000006u
#define SF_Q_ENTRIES(q)       (((q) == 1u) ? 32u : ((q) == 3u) ? 16u : 24u)
#else
#define SF_NUM_THREADS        4u
#define SF_WIDTH              6u
#define SF_CKPTS              32u
#define SF_NUM_PORTS          10u
#define SF_NUM_QUEUES         5u
#define SF_ROB_SEGS           40u
#define SF_INT_PREGS          288u
#define SF_FP_PREGS           224u
#define SF_INT_SPEC_POOL      163u
#define SF_FP_SPEC_POOL       95u
#define SF_LD_CREDITS         48u
#define SF_ST_CREDITS         32u
#define SF_VERSION_RESET      0x000A2064u
#define SF_WEIGHT_RESET       0x00001111u
#define SF_FENCEABLE_PORTS    0x0000012Cu
#define SF_FENCE_PAIR         0x0000000Cu
#define SF_Q_ENTRIES(q)       (((q) == 3u) ? 16u : 32u)
#endif

#define SF_NUM_RES            (6u + SF_NUM_QUEUES)
#define SF_THREAD_BITS        ((1u << SF_NUM_THREADS) - 1u)
#define SF_PORT_BITS          ((1u << SF_NUM_PORTS) - 1u)

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define SF_ID                 0x000u
#define SF_VERSION            0x004u
#define SF_MODE               0x008u
#define SF_CTRL               0x00Cu
#define SF_DRAIN_BOUND        0x010u
#define SF_STATUS             0x014u
#define SF_ERROR              0x018u
#define SF_IRQ_STATUS         0x01Cu
#define SF_IRQ_ENABLE         0x020u
#define SF_THREAD_STATE       0x024u
#define SF_APPLY              0x028u
#define SF_FENCE              0x02Cu
#define SF_FENCE_STATE        0x030u
#define SF_REPLAY_THRESH      0x034u
#define SF_WEIGHT             0x038u
#define SF_STARVE_BOUND       0x03Cu
#define SF_WEIGHT_LIVE        0x040u
#define SF_STARVE_LIVE        0x044u
#define SF_THREAD_REQ         0x048u
#define SF_FREE_IREG          0x04Cu
#define SF_FREE_FREG          0x050u

/* -----------------------------------------------------------------------------
 * Per-thread registers, t is the thread and r the resource
 * ----------------------------------------------------------------------------- */
#define SF_LIMIT(t, r)        (0x200u + 0x80u * (t) + 4u * (r))
#define SF_RESERVE(t, r)      (0x240u + 0x80u * (t) + 4u * (r))
#define SF_LIMIT_LIVE(t, r)   (0x400u + 0x80u * (t) + 4u * (r))
#define SF_RESERVE_LIVE(t, r) (0x440u + 0x80u * (t) + 4u * (r))
#define SF_OCC(t, r)          (0x600u + 0x80u * (t) + 4u * (r))
#define SF_COUNTER(t, i)      (0x800u + 0x80u * (t) + 4u * (i))

/* resources */
#define SF_RES_ROB            0u
#define SF_RES_IREG           1u
#define SF_RES_FREG           2u
#define SF_RES_CKPT           3u
#define SF_RES_LDC            4u
#define SF_RES_STC            5u
#define SF_RES_Q(q)           (6u + (q))

/* counter indices */
#define SF_CNT_RENAMED        0u
#define SF_CNT_RETIRED        1u
#define SF_CNT_REPLAYED       2u
#define SF_CNT_FALLBACK       3u
#define SF_CNT_STALL(code)    (16u + (code))

/* stall reason codes */
#define SF_STALL_EMPTY        1u
#define SF_STALL_ROB          2u
#define SF_STALL_IREG         3u
#define SF_STALL_FREG         4u
#define SF_STALL_IQ           5u
#define SF_STALL_LDQ          6u
#define SF_STALL_STQ          7u
#define SF_STALL_SERIAL       8u
#define SF_STALL_RECOV        9u
#define SF_STALL_BRCAP        10u  /* reserved, reads zero */
#define SF_STALL_SLOTS        11u
#define SF_STALL_STATE        12u

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */
#define SF_ID_VALUE                 0x5346534Du

#define SF_VERSION_THREADS(v)       ((v) & 0xFu)
#define SF_VERSION_WIDTH(v)         (((v) >> 4) & 0xFu)
#define SF_VERSION_CKPTS(v)         (((v) >> 8) & 0xFFu)
#define SF_VERSION_PORTS(v)         (((v) >> 16) & 0xFFu)
#define SF_VERSION_EDGE             (1u << 24)

#define SF_MODE_MASK                0x7u

#define SF_CTRL_FLUSH               (1u << 0)

#define SF_DRAIN_BOUND_MASK         0xFFFFu

#define SF_STATUS_BUSY              (1u << 0)
#define SF_STATUS_MODE_CHANGE       (1u << 1)
#define SF_STATUS_FENCE_CHANGE      (1u << 2)

#define SF_ERR_ADDR                 (1u << 0)
#define SF_ERR_READ_ONLY            (1u << 1)
#define SF_ERR_MODE                 (1u << 2)
#define SF_ERR_BUSY                 (1u << 3)
#define SF_ERR_FENCE                (1u << 4)
#define SF_ERR_RESERVE_LIMIT        (1u << 5)
#define SF_ERR_RESERVE_POOL         (1u << 6)
#define SF_ERR_FLOOR                (1u << 7)
#define SF_ERR_LIMIT_POOL           (1u << 8)
#define SF_ERR_RANGE                (1u << 9)

#define SF_IRQ_DONE                 (1u << 0)
#define SF_IRQ_ERROR                (1u << 1)

#define SF_THREAD_STATE_SHIFT(t)    (4u * (t))
#define SF_THREAD_STATE_MASK        0x7u
#define SF_THREAD_STATE_OF(v, t)    (((v) >> SF_THREAD_STATE_SHIFT(t)) & SF_THREAD_STATE_MASK)
#define SF_TS_OFFLINE               0u
#define SF_TS_ACTIVE                1u
#define SF_TS_STOPPING              2u
#define SF_TS_PARKED                3u
#define SF_TS_RELEASING             4u

#define SF_APPLY_GO                 (1u << 0)

#define SF_FENCE_PORT(p)            (1u << (p))
#define SF_FENCE_STATE_DONE(p)      (1u << (p))
#define SF_FENCE_STATE_BUSY(p)      (1u << (16u + (p)))

#define SF_REPLAY_THRESH_MASK       0xFFu

#define SF_WEIGHT_SHIFT(t)          (4u * (t))
#define SF_WEIGHT_MASK              0xFu
#define SF_WEIGHT_OF(v, t)          (((v) >> SF_WEIGHT_SHIFT(t)) & SF_WEIGHT_MASK)
#define SF_STARVE_BOUND_MASK        0x3Fu
#define SF_STARVE_BOUND_MAX         32u
#define SF_STARVE_BOUND_MIN         SF_NUM_THREADS

#define SF_THREAD_REQ_PARK(t)       (1u << (t))
#define SF_THREAD_REQ_PARK_ACK(t)   (1u << (8u + (t)))
#define SF_THREAD_REQ_OFFLINE(t)    (1u << (16u + (t)))
#define SF_THREAD_REQ_OFFLINE_ACK(t) (1u << (24u + (t)))

#define SF_LIMIT_MASK               0x3FFu
#define SF_LIMIT_BITS               SF_LIMIT_MASK
#define SF_RESERVE_BITS             SF_LIMIT_MASK
#define SF_LIMIT_LIVE_BITS          SF_LIMIT_MASK
#define SF_RESERVE_LIVE_BITS        SF_LIMIT_MASK
#define SF_OCC_BITS                 SF_LIMIT_MASK

/* -----------------------------------------------------------------------------
 * Access types and implemented bits
 * ----------------------------------------------------------------------------- */
#define SF_ACCESS_RW                0u
#define SF_ACCESS_RO                1u
#define SF_ACCESS_W1C               2u
#define SF_ACCESS_WO                3u

#define SF_ID_ACCESS                SF_ACCESS_RO
#define SF_VERSION_ACCESS           SF_ACCESS_RO
#define SF_MODE_ACCESS              SF_ACCESS_RW
#define SF_CTRL_ACCESS              SF_ACCESS_RW
#define SF_DRAIN_BOUND_ACCESS       SF_ACCESS_RW
#define SF_STATUS_ACCESS            SF_ACCESS_RO
#define SF_ERROR_ACCESS             SF_ACCESS_W1C
#define SF_IRQ_STATUS_ACCESS        SF_ACCESS_W1C
#define SF_IRQ_ENABLE_ACCESS        SF_ACCESS_RW
#define SF_THREAD_STATE_ACCESS      SF_ACCESS_RO
#define SF_APPLY_ACCESS             SF_ACCESS_WO
#define SF_FENCE_ACCESS             SF_ACCESS_RW
#define SF_FENCE_STATE_ACCESS       SF_ACCESS_RO
#define SF_REPLAY_THRESH_ACCESS     SF_ACCESS_RW
#define SF_WEIGHT_ACCESS            SF_ACCESS_RW
#define SF_STARVE_BOUND_ACCESS      SF_ACCESS_RW
#define SF_WEIGHT_LIVE_ACCESS       SF_ACCESS_RO
#define SF_STARVE_LIVE_ACCESS       SF_ACCESS_RO
#define SF_THREAD_REQ_ACCESS        SF_ACCESS_RO
#define SF_FREE_IREG_ACCESS         SF_ACCESS_RO
#define SF_FREE_FREG_ACCESS         SF_ACCESS_RO
#define SF_LIMIT_ACCESS             SF_ACCESS_RW
#define SF_RESERVE_ACCESS           SF_ACCESS_RW
#define SF_LIMIT_LIVE_ACCESS        SF_ACCESS_RO
#define SF_RESERVE_LIVE_ACCESS      SF_ACCESS_RO
#define SF_OCC_ACCESS               SF_ACCESS_RO
#define SF_COUNTER_ACCESS           SF_ACCESS_RO

/* bits cleared by writing one, bit 1 of IRQ_STATUS is read only */
#define SF_ERROR_W1C                SF_ERROR_BITS
#define SF_IRQ_STATUS_W1C           SF_IRQ_DONE

#define SF_ID_BITS                  0xFFFFFFFFu
#define SF_VERSION_BITS             0x01FFFFFFu
#define SF_MODE_BITS                SF_MODE_MASK
#define SF_CTRL_BITS                SF_CTRL_FLUSH
#define SF_DRAIN_BOUND_BITS         SF_DRAIN_BOUND_MASK
#define SF_STATUS_BITS              0x7u
#define SF_ERROR_BITS               0x3FFu
#define SF_IRQ_STATUS_BITS          (SF_IRQ_DONE | SF_IRQ_ERROR)
#define SF_IRQ_ENABLE_BITS          (SF_IRQ_DONE | SF_IRQ_ERROR)
#define SF_THREAD_STATE_BITS        (0x77777777u & ((1u << (4u * SF_NUM_THREADS)) - 1u))
#define SF_APPLY_BITS               SF_APPLY_GO
#define SF_FENCE_BITS               SF_PORT_BITS
#define SF_FENCE_STATE_BITS         (SF_PORT_BITS | (SF_PORT_BITS << 16))
#define SF_REPLAY_THRESH_BITS       SF_REPLAY_THRESH_MASK
#define SF_WEIGHT_BITS              ((1u << (4u * SF_NUM_THREADS)) - 1u)
#define SF_STARVE_BOUND_BITS        SF_STARVE_BOUND_MASK
#define SF_THREAD_REQ_BITS          (SF_THREAD_BITS * 0x01010101u)
#define SF_FREE_IREG_BITS           SF_LIMIT_MASK
#define SF_FREE_FREG_BITS           SF_LIMIT_MASK
#define SF_WEIGHT_LIVE_BITS         SF_WEIGHT_BITS
#define SF_STARVE_LIVE_BITS         SF_STARVE_BOUND_BITS
#define SF_COUNTER_BITS             0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define SF_MODE_RESET               1u
#define SF_CTRL_RESET               0u
#define SF_DRAIN_BOUND_RESET        1024u
#define SF_THREAD_STATE_RESET       0x00000001u
#define SF_REPLAY_THRESH_RESET      64u
#define SF_STARVE_BOUND_RESET       16u

#define SF_ID_RESET                 SF_ID_VALUE
#define SF_STATUS_RESET             0u
#define SF_ERROR_RESET              0u
#define SF_IRQ_STATUS_RESET         0u
#define SF_IRQ_ENABLE_RESET         0u
#define SF_APPLY_RESET              0u
#define SF_FENCE_RESET              0u
#define SF_FENCE_STATE_RESET        0u
#define SF_THREAD_REQ_RESET         0u
#define SF_FREE_IREG_RESET          (SF_INT_PREGS - 1u)
#define SF_FREE_FREG_RESET          (SF_FP_PREGS - 1u)
#define SF_WEIGHT_LIVE_RESET        SF_WEIGHT_RESET
#define SF_STARVE_LIVE_RESET        SF_STARVE_BOUND_RESET

/* reserves reset to their floors, limits to the pools */
#define SF_FLOOR_ROB                2u
#define SF_FLOOR_REG                6u
#define SF_FLOOR_CKPT               0u
#define SF_FLOOR_OTHER              1u

#define SF_FLOOR(r)                 ((r) == SF_RES_ROB ? SF_FLOOR_ROB :                       \
                                     (r) == SF_RES_IREG || (r) == SF_RES_FREG ? SF_FLOOR_REG : \
                                     (r) == SF_RES_CKPT ? SF_FLOOR_CKPT : SF_FLOOR_OTHER)
#define SF_POOL(r)                  ((r) == SF_RES_ROB ? SF_ROB_SEGS :         \
                                     (r) == SF_RES_IREG ? SF_INT_SPEC_POOL :   \
                                     (r) == SF_RES_FREG ? SF_FP_SPEC_POOL :    \
                                     (r) == SF_RES_CKPT ? SF_CKPTS :           \
                                     (r) == SF_RES_LDC ? SF_LD_CREDITS :       \
                                     (r) == SF_RES_STC ? SF_ST_CREDITS :       \
                                     SF_Q_ENTRIES((r) - SF_RES_Q(0u)))
#define SF_LIMIT_RESET(r)           SF_POOL(r)
#define SF_RESERVE_RESET(r)         SF_FLOOR(r)

/* mapped words of the counter block */
#define SF_CNT_FIRST_STALL          SF_CNT_STALL(SF_STALL_EMPTY)
#define SF_CNT_LAST_STALL           SF_CNT_STALL(SF_STALL_STATE)
#define SF_CNT_MAPPED(i)            ((i) <= SF_CNT_FALLBACK ||                                \
                                     ((i) >= SF_CNT_FIRST_STALL && (i) <= SF_CNT_LAST_STALL))

#endif
