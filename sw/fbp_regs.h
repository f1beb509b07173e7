#ifndef FBP_REGS_H
#define FBP_REGS_H

#include <stdint.h>

/* global registers */
#define FBP_ID                0x000u
#define FBP_CONFIG            0x004u
#define FBP_CTRL              0x008u
#define FBP_ITER              0x00Cu
#define FBP_TIME              0x010u
#define FBP_STORE_STATUS      0x014u
#define FBP_MALFORMED         0x018u
#define FBP_STALE             0x01Cu
#define FBP_IRQ_STATUS        0x020u
#define FBP_IRQ_ENABLE        0x024u

#define FBP_ID_VALUE          0x46425044u

/* per-patch registers */
#define FBP_PATCH_BASE        0x100u
#define FBP_PATCH_STRIDE      0x040u
#define FBP_PATCH(p, reg)     (FBP_PATCH_BASE + FBP_PATCH_STRIDE * (uint32_t)(p) + (reg))

#define FBP_P_CTRL            0x00u
#define FBP_P_PROFILE         0x04u
#define FBP_P_ACTIVE          0x08u
#define FBP_P_PERIOD          0x0Cu
#define FBP_P_STATUS          0x10u
#define FBP_P_ROUNDS          0x14u
#define FBP_P_JOBS            0x18u
#define FBP_P_COMMITS         0x1Cu
#define FBP_P_DROPS           0x20u
#define FBP_P_REPEATS         0x24u
#define FBP_P_FAILURES        0x28u
#define FBP_P_LATE            0x2Cu
#define FBP_P_MAX_LATENCY     0x30u
#define FBP_P_FAULTS          0x34u
#define FBP_P_WEIGHT          0x38u
#define FBP_P_OSD             0x3Cu

/* CONFIG fields */
#define FBP_CONFIG_PATCHES(v)       ((v) & 0xFu)
#define FBP_CONFIG_WINDOW(v)        (((v) >> 4) & 0xFu)
#define FBP_CONFIG_ENGINES(v)       (((v) >> 8) & 0xFu)
#define FBP_CONFIG_MSG_WIDTH(v)     (((v) >> 12) & 0xFu)

/* CTRL and ITER fields */
#define FBP_CTRL_ENABLE             (1u << 0)
#define FBP_ITER_GUARANTEED(n)      ((uint32_t)(n) & 0x3Fu)
#define FBP_ITER_MAXIMUM(n)         (((uint32_t)(n) & 0x3Fu) << 8)
#define FBP_ITER_MAXIMUM_LIMIT      32u
#define FBP_TIME_STAMP(v)           ((v) & 0xFFFFu)

/* STORE_STATUS fields */
#define FBP_SLOT_EMPTY              0u
#define FBP_SLOT_LOADING            1u
#define FBP_SLOT_CHECKING           2u
#define FBP_SLOT_ACTIVE             3u
#define FBP_STORE_SLOT_STATE(v, s)  (((v) >> (2u * (s))) & 0x3u)
#define FBP_STORE_ERROR(v)          (((v) >> 8) & 0xFu)
#define FBP_STORE_ERROR_SLOT(v)     (((v) >> 12) & 0x3u)

/* STORE_STATUS error codes */
#define FBP_STORE_OK                0u
#define FBP_STORE_BANK              1u
#define FBP_STORE_RANGE             2u
#define FBP_STORE_COUNT             3u
#define FBP_STORE_REACH             4u
#define FBP_STORE_LAYOUT            5u
#define FBP_STORE_LIMIT             6u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define FBP_IRQ_FAULT               (1u << 0)
#define FBP_IRQ_LATE                (1u << 1)
#define FBP_IRQ_STORE               (1u << 2)

/* P_CTRL fields */
#define FBP_P_CTRL_ENABLE           (1u << 0)
#define FBP_P_CTRL_WINDOW(w)        (((uint32_t)(w) & 0xFu) << 4)
#define FBP_P_CTRL_COMMIT(c)        (((uint32_t)(c) & 0xFu) << 8)
#define FBP_P_CTRL_FLUSH            (1u << 16)

/* P_PROFILE and P_ACTIVE fields */
#define FBP_P_PROFILE_SLOT(s)       ((uint32_t)(s) & 0x3u)
#define FBP_P_PROFILE_PHASE(p)      (((uint32_t)(p) & 0x7u) << 4)
#define FBP_P_PROFILE_ROUND(r)      (((uint32_t)(r) & 0xFFFFu) << 16)
#define FBP_P_ACTIVE_SLOT(v)        ((v) & 0x3u)
#define FBP_P_ACTIVE_PHASE(v)       (((v) >> 4) & 0x7u)
#define FBP_P_ACTIVE_PENDING        (1u << 8)
#define FBP_P_ACTIVE_BOUNDARY(v)    (((v) >> 16) & 0xFFFFu)

/* P_PERIOD, MAX_LATENCY and P_WEIGHT fields */
#define FBP_P_PERIOD_CYCLES(n)      ((uint32_t)(n) & 0xFFFFu)
#define FBP_P_MAX_LATENCY_CYCLES(v) ((v) & 0xFFFFu)
#define FBP_P_WEIGHT_CREDIT(n)      ((uint32_t)(n) & 0x3Fu)

/* P_OSD fields */
#define FBP_P_OSD_ENABLE            (1u << 0)
#define FBP_P_OSD_EXTRAS(n)         (((uint32_t)(n) & 0x3Fu) << 8)
#define FBP_P_OSD_EXTRAS_OF(v)      (((v) >> 8) & 0x3Fu)

/* P_STATUS fields */
#define FBP_P_STATUS_STATE(v)       ((v) & 0x7u)
#define FBP_P_STATUS_FAULT(v)       (((v) >> 4) & 0x7u)
#define FBP_P_STATUS_EXPECTED(v)    (((v) >> 16) & 0xFFFFu)

#define FBP_STATE_DISABLED          0u
#define FBP_STATE_ARMED             1u
#define FBP_STATE_RUNNING           2u
#define FBP_STATE_ENDING            3u
#define FBP_STATE_FAULTED           4u
#define FBP_STATE_FLUSHING          5u

#define FBP_FAULT_MISSING           1u
#define FBP_FAULT_SHARE             2u
#define FBP_FAULT_DET_FULL          3u

/* profile port addresses */
#define FBP_TABLE_SLOT_HEADER       0u
#define FBP_TABLE_PHASE_HEADER      1u
#define FBP_TABLE_DETECTORS         2u
#define FBP_TABLE_BEATS             3u
#define FBP_TABLE_PRIORS            4u
#define FBP_TABLE_OBSERVABLES       5u
#define FBP_TABLE_ACTIVATE          7u
#define FBP_PHASE_SLOT_LEVEL        7u

#define FBP_PROFILE_ADDR(slot, phase, table, index)                                  \
  ((((uint32_t)(slot) & 0x3u) << 20) | (((uint32_t)(phase) & 0x7u) << 17) |          \
   (((uint32_t)(table) & 0x7u) << 14) | (((uint32_t)(index) & 0x7FFu) << 3))

/* table sizes in words */
#define FBP_TABLE_DETECTORS_WORDS   288u
#define FBP_TABLE_BEATS_WORDS       512u
#define FBP_TABLE_PRIORS_WORDS      24u
#define FBP_TABLE_OBSERVABLES_WORDS 9u

/* slot header word */
#define FBP_SLOT_PHASES(n)          ((uint64_t)(n) & 0xFu)
#define FBP_SLOT_ALPHA(n)           (((uint64_t)(n) & 0xFu) << 8)
#define FBP_SLOT_LEG_ITERATIONS(k, n) (((uint64_t)(n) & 0x3Fu) << (16u * (uint32_t)(k)))
#define FBP_SLOT_LEG_GAMMA(k, n)    (((uint64_t)(n) & 0xFu) << (16u * (uint32_t)(k) + 8u))
#define FBP_SLOT_PHASES_MAX         6u

/* phase header word */
#define FBP_PHASE_CHECKS(n)         ((uint64_t)(n) & 0xFFFFu)
#define FBP_PHASE_DETECTORS(n)      (((uint64_t)(n) & 0xFFFFu) << 16)
#define FBP_PHASE_MECHANISMS(n)     (((uint64_t)(n) & 0xFFFFu) << 32)
#define FBP_PHASE_BEATS(n)          (((uint64_t)(n) & 0xFFu) << 48)
#define FBP_PHASE_CONTINUED(b)      ((uint64_t)1u << (56u + (uint32_t)(b)))
#define FBP_PHASE_BEATS_MAX         7u
#define FBP_PHASE_CHECKS_MAX        288u
#define FBP_PHASE_DETECTORS_MAX     96u
#define FBP_PHASE_MECHANISMS_MAX    288u
#define FBP_PHASE_EDGES_MAX         864u

/* detector term, 16 bits, four to a word */
#define FBP_TERM_CHECK(n)           ((uint32_t)(n) & 0x1FFu)
#define FBP_TERM_OFFSET(n)          (((uint32_t)(n) & 0x7u) << 9)
#define FBP_TERM_START_DISABLE      (1u << 12)
#define FBP_TERM_SWAP_RULE(n)       (((uint32_t)(n) & 0x3u) << 13)
#define FBP_TERM_VALID              (1u << 15)
#define FBP_SWAP_KEEP               0u
#define FBP_SWAP_DROP               1u
#define FBP_SWAP_DISABLE            2u

/* beat lane, 32 bits, two to a word */
#define FBP_LANE_MECH(n)            ((uint32_t)(n) & 0x1FFu)
#define FBP_LANE_BACK(n)            (((uint32_t)(n) & 0x7u) << 9)
#define FBP_LANE_FIRST              (1u << 12)
#define FBP_LANE_KEEP               (1u << 13)
#define FBP_LANE_VALID              (1u << 14)
#define FBP_LANE_DET(n)             (((uint32_t)(n) & 0x7Fu) << 16)
#define FBP_LOOKBACK_MAX            6u

/* frame-update record fields */
#define FBP_RECORD_PATCH(r)         ((uint32_t)((r) & 0xFu))
#define FBP_RECORD_FIRST_ROUND(r)   ((uint32_t)(((r) >> 4) & 0xFFFFu))
#define FBP_RECORD_ROUNDS(r)        ((uint32_t)(((r) >> 20) & 0xFu))
#define FBP_RECORD_OBSERVABLES(r)   ((uint32_t)(((r) >> 24) & 0x3u))
#define FBP_RECORD_FAILED(r)        ((uint32_t)(((r) >> 26) & 0x1u))
#define FBP_RECORD_LATE(r)          ((uint32_t)(((r) >> 27) & 0x1u))
#define FBP_RECORD_FINAL(r)         ((uint32_t)(((r) >> 28) & 0x1u))
#define FBP_RECORD_FAULT(r)         ((uint32_t)(((r) >> 29) & 0x1u))
#define FBP_RECORD_ITERATIONS(r)    ((uint32_t)(((r) >> 30) & 0x3Fu))
#define FBP_RECORD_LATENCY(r)       ((uint32_t)(((r) >> 38) & 0xFFFFu))
#define FBP_RECORD_FAULT_CAUSE(r)   ((uint32_t)(((r) >> 54) & 0x7u))

#endif
