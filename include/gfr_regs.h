/* Guardafui-ROB register map */

#ifndef GFR_REGS_H
#define GFR_REGS_H

#include <stdint.h>

/* Identification */
#define GFR_ID_VALUE                0x47465242u
#define GFR_VERSION_VALUE           0x00010000u

/* Global registers */
#define GFR_ID                      0x0000u
#define GFR_VERSION                 0x0004u
#define GFR_BUILD                   0x0008u
#define GFR_STATUS                  0x000Cu
#define GFR_TICK_CYCLES             0x0010u
#define GFR_QUAR_TIME_US            0x0014u
#define GFR_GLB_IRQ_STATUS          0x0018u
#define GFR_GLB_IRQ_ENABLE          0x001Cu
#define GFR_DESC_CAP_INFO           0x0020u
#define GFR_DESC_CAP_DATA(i)        (0x0024u + 4u * (i))
#define GFR_CPL_CAP_INFO            0x0040u
#define GFR_CPL_CAP_DATA(i)         (0x0044u + 4u * (i))
#define GFR_GUARD_CAP_INFO          0x0060u
#define GFR_GUARD_CAP_BLOCK         0x0064u
#define GFR_GUARD_CAP_GUARD         0x0068u

/* BUILD fields */
#define GFR_BUILD_DATA_BYTES(v)     ((v) & 0xFFu)
#define GFR_BUILD_STREAMS(v)        (((v) >> 8) & 0xFFu)
#define GFR_BUILD_FUNCS(v)          (((v) >> 16) & 0xFFu)
#define GFR_BUILD_LOG2_TAGS(v)      (((v) >> 24) & 0xFFu)

/* STATUS bits */
#define GFR_STATUS_INIT_DONE        (1u << 0)

/* Capture info */
#define GFR_CAP_VALID               (1u << 31)
#define GFR_CAP_CAUSE(v)            ((v) & 0xFu)

/* Descriptor capture causes */
#define GFR_DCAP_LEN_ZERO           1u
#define GFR_DCAP_LEN_LARGE          2u
#define GFR_DCAP_ADDR_WRAP          3u
#define GFR_DCAP_STREAM_RANGE       4u
#define GFR_DCAP_FUNC_MISMATCH      5u
#define GFR_DCAP_STREAM_DISABLED    6u
#define GFR_DCAP_STREAM_RESET       7u
#define GFR_DCAP_PI_LENGTH          8u

/* Guard capture fields */
#define GFR_GCAP_STREAM(v)          ((v) & 0x3Fu)
#define GFR_GCAP_FUNC(v)            (((v) >> 8) & 0xFu)
#define GFR_GCAP_USER(v)            (((v) >> 16) & 0xFFu)
#define GFR_GCAP_PI_4K              (1u << 24)
#define GFR_GCAP_BLOCK(v)           ((v) & 0x7FFu)
#define GFR_GCAP_RECEIVED(v)        ((v) & 0xFFFFu)
#define GFR_GCAP_EXPECTED(v)        (((v) >> 16) & 0xFFFFu)

/* Completion capture causes */
#define GFR_CCAP_UNEXPECTED         1u
#define GFR_CCAP_WRONG_REQ          2u
#define GFR_CCAP_BYTE_COUNT         3u
#define GFR_CCAP_LOWER_ADDR         4u
#define GFR_CCAP_PAYLOAD            5u
#define GFR_CCAP_LENGTH             6u
#define GFR_CCAP_BOUNDARY           7u

/* Global interrupt bits */
#define GFR_GIRQ_UNEXPECTED         (1u << 0)
#define GFR_GIRQ_WRONG_REQ          (1u << 1)
#define GFR_GIRQ_MISSIZED           (1u << 2)
#define GFR_GIRQ_MALFORMED          (1u << 3)

/* Per-function registers, unmapped for functions the build lacks */
#define GFR_FN_BASE(f)              (0x1000u + 0x80u * (f))
#define GFR_FN_CTRL(f)              (GFR_FN_BASE(f) + 0x00u)
#define GFR_FN_STATUS(f)            (GFR_FN_BASE(f) + 0x04u)
#define GFR_FN_REQ_ID(f)            (GFR_FN_BASE(f) + 0x08u)
#define GFR_FN_TAGS_USED(f)         (GFR_FN_BASE(f) + 0x0Cu)
#define GFR_FN_BLKS_USED(f)         (GFR_FN_BASE(f) + 0x10u)
#define GFR_FN_SH_TAG_QUOTA(f)      (GFR_FN_BASE(f) + 0x14u)
#define GFR_FN_SH_BLK_QUOTA(f)      (GFR_FN_BASE(f) + 0x18u)
#define GFR_FN_SH_MRRS(f)           (GFR_FN_BASE(f) + 0x1Cu)
#define GFR_FN_SH_WEIGHT(f)         (GFR_FN_BASE(f) + 0x20u)
#define GFR_FN_SH_TIMEOUT_US(f)     (GFR_FN_BASE(f) + 0x24u)
#define GFR_FN_IRQ_STATUS(f)        (GFR_FN_BASE(f) + 0x28u)
#define GFR_FN_IRQ_ENABLE(f)        (GFR_FN_BASE(f) + 0x2Cu)
#define GFR_FN_LIVE_TAG_QUOTA(f)    (GFR_FN_BASE(f) + 0x30u)
#define GFR_FN_LIVE_BLK_QUOTA(f)    (GFR_FN_BASE(f) + 0x34u)
#define GFR_FN_LIVE_MRRS(f)         (GFR_FN_BASE(f) + 0x38u)
#define GFR_FN_LIVE_WEIGHT(f)       (GFR_FN_BASE(f) + 0x3Cu)
#define GFR_FN_LIVE_TIMEOUT_US(f)   (GFR_FN_BASE(f) + 0x40u)

/* FN_CTRL bits */
#define GFR_FN_CTRL_ENABLE          (1u << 0)
#define GFR_FN_CTRL_COMMIT          (1u << 1)
#define GFR_FN_CTRL_RESET           (1u << 2)

/* FN_STATUS bits */
#define GFR_FN_STATUS_COMMIT_PENDING (1u << 0)
#define GFR_FN_STATUS_RESET_BUSY    (1u << 1)

/* MRRS codes, 128 << code bytes */
#define GFR_MRRS_128                0u
#define GFR_MRRS_256                1u
#define GFR_MRRS_512                2u
#define GFR_MRRS_1024               3u
#define GFR_MRRS_2048               4u
#define GFR_MRRS_4096               5u

/* Function interrupt bits */
#define GFR_FIRQ_UR                 (1u << 0)
#define GFR_FIRQ_CA                 (1u << 1)
#define GFR_FIRQ_POISON             (1u << 2)
#define GFR_FIRQ_TIMEOUT            (1u << 3)
#define GFR_FIRQ_HALTED             (1u << 4)
#define GFR_FIRQ_RESET_DONE         (1u << 5)
#define GFR_FIRQ_DESC_DONE          (1u << 6)
#define GFR_FIRQ_REQ_ID_REJECT      (1u << 7)
#define GFR_FIRQ_GUARD              (1u << 8)

/* Statistics counters, bank f for function f, bank 16 the totals on every build */
#define GFR_CNT_GLOBAL_BANK         16u
#define GFR_CNT(bank, evt)          (0x2000u + 0x40u * (bank) + 4u * (evt))

#define GFR_EVT_DESC_ACCEPTED       0u
#define GFR_EVT_DESC_MALFORMED      1u
#define GFR_EVT_READ_ISSUED         2u
#define GFR_EVT_READ_REISSUED       3u
#define GFR_EVT_CPL_ACCEPTED        4u
#define GFR_EVT_CPL_UNEXPECTED      5u
#define GFR_EVT_CPL_WRONG_REQ       6u
#define GFR_EVT_CPL_MISSIZED        7u
#define GFR_EVT_CPL_LATE            8u
#define GFR_EVT_CPL_UR              9u
#define GFR_EVT_CPL_CA              10u
#define GFR_EVT_CPL_POISONED        11u
#define GFR_EVT_READ_TIMEOUT        12u
#define GFR_EVT_STREAM_ABORT        13u
#define GFR_EVT_READ_RELEASED       14u
#define GFR_EVT_DESC_DONE           15u

/* Guard failure counters, banked as the statistics counters */
#define GFR_GUARD_FAIL_CNT(bank)    (0x2800u + 4u * (bank))

/* Per-stream registers, unmapped for streams the build lacks */
#define GFR_ST_BASE(s)              (0x4000u + 0x20u * (s))
#define GFR_ST_CTRL(s)              (GFR_ST_BASE(s) + 0x00u)
#define GFR_ST_FUNC(s)              (GFR_ST_BASE(s) + 0x04u)
#define GFR_ST_SH_LIMIT(s)          (GFR_ST_BASE(s) + 0x08u)
#define GFR_ST_SH_POLICY(s)         (GFR_ST_BASE(s) + 0x0Cu)
#define GFR_ST_LIVE_LIMIT(s)        (GFR_ST_BASE(s) + 0x10u)
#define GFR_ST_LIVE_POLICY(s)       (GFR_ST_BASE(s) + 0x14u)
#define GFR_ST_STATUS(s)            (GFR_ST_BASE(s) + 0x18u)
#define GFR_ST_CREDITS(s)           (GFR_ST_BASE(s) + 0x1Cu)

/* ST_CTRL bits */
#define GFR_ST_CTRL_ENABLE          (1u << 0)
#define GFR_ST_CTRL_HALT_CLEAR      (1u << 1)

/* ST_STATUS fields */
#define GFR_ST_STATUS_HALTED        (1u << 0)
#define GFR_ST_STATUS_BLKS_USED(v)  (((v) >> 16) & 0x3FFu)

/* Expiry policy */
#define GFR_POLICY_REISSUE          0u
#define GFR_POLICY_ABORT            1u

/* Descriptor bits 127:96 */
#define GFR_DESC_W3_STREAM(s)       ((uint32_t)(s) & 0xFFu)
#define GFR_DESC_W3_FUNC(f)         (((uint32_t)(f) & 0xFFu) << 8)
#define GFR_DESC_W3_IRQ_ON_DONE     (1u << 16)
#define GFR_DESC_W3_PI_CHECK        (1u << 17)
#define GFR_DESC_W3_PI_4K           (1u << 18)
#define GFR_DESC_W3_USER(u)         (((uint32_t)(u) & 0xFFu) << 24)

/* Protection information */
#define GFR_PI_BYTES                8u
#define GFR_PI_BLOCK_512            520u
#define GFR_PI_BLOCK_4K             4104u
#define GFR_PI_GUARD_POLY           0x8BB7u
#define GFR_PI_GUARD_CHECK          0xD0DBu
#define GFR_PI_APP_TAG_ESCAPE       0xFFFFu

/* TUSER fields */
#define GFR_TUSER_ERR(v)            ((v) & 0x7u)
#define GFR_TUSER_USER(v)           (((v) >> 3) & 0xFFu)
#define GFR_TUSER_GUARD             (1u << 11)

/* TUSER error codes */
#define GFR_ERR_NONE                0u
#define GFR_ERR_POISON              1u
#define GFR_ERR_UR                  2u
#define GFR_ERR_CA                  3u
#define GFR_ERR_ABORT               4u
#define GFR_ERR_RESET               5u

#endif
