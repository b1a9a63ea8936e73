/* Storsjon-ICE register map, byte offsets from the block's APB base */
#ifndef SJ_ICE_REGS_H
#define SJ_ICE_REGS_H

#define SJ_ICE_ID_VALUE 0x534A4943u

/* Identification and status */
#define SJ_ICE_ID            0x000u
#define SJ_ICE_BUILD         0x004u
#define SJ_ICE_STATUS        0x008u
#define SJ_ICE_IRQ_STATUS    0x010u
#define SJ_ICE_IRQ_ENABLE    0x014u

#define SJ_ICE_BUILD_LANES(v)      ((v) & 0xFu)
#define SJ_ICE_BUILD_SLOTS(v)      (((v) >> 4) & 0x1FFu)
#define SJ_ICE_BUILD_CONTEXTS(v)   (((v) >> 13) & 0x1FFu)
#define SJ_ICE_BUILD_NAMESPACES(v) (((v) >> 22) & 0x3Fu)

#define SJ_ICE_STATUS_KEK_VALID (1u << 0)
#define SJ_ICE_STATUS_KM_READY  (1u << 1)

#define SJ_ICE_IRQ_CTX_ERROR  (1u << 0)
#define SJ_ICE_IRQ_DESC_ERROR (1u << 1)
#define SJ_ICE_IRQ_LOAD_DONE  (1u << 2)
#define SJ_ICE_IRQ_ZERO_DONE  (1u << 3)
#define SJ_ICE_IRQ_NS_DONE    (1u << 4)

/* Namespace table */
#define SJ_ICE_NS_SEL      0x020u
#define SJ_ICE_NS_CFG      0x024u
#define SJ_ICE_NS_UNIT     0x028u
#define SJ_ICE_NS_FIRST_LO 0x02Cu
#define SJ_ICE_NS_FIRST_HI 0x030u
#define SJ_ICE_NS_LAST_LO  0x034u
#define SJ_ICE_NS_LAST_HI  0x038u
#define SJ_ICE_NS_CMD      0x03Cu
#define SJ_ICE_NS_STATE    0x040u

#define SJ_ICE_NS_CFG_ROTATE    (1u << 0)
#define SJ_ICE_NS_CFG_LIMIT44   (1u << 1)
#define SJ_ICE_NS_CFG_BASE(s)   (((s) & 0xFFu) << 8)
#define SJ_ICE_NS_CFG_M(m)      ((((m) - 1u) & 0xFu) << 16)
#define SJ_ICE_NS_CFG_SHIFT(s)  (((s) & 0x3Fu) << 24)

#define SJ_ICE_NS_CMD_COMMIT  (1u << 0)
#define SJ_ICE_NS_CMD_DISABLE (1u << 1)
#define SJ_ICE_NS_CMD_BUSY    (1u << 0)
#define SJ_ICE_NS_CMD_RESULT(v) (((v) >> 4) & 0x7u)

#define SJ_ICE_NS_OK        1u
#define SJ_ICE_NS_ENABLED   2u
#define SJ_ICE_NS_UNIT_SIZE 3u
#define SJ_ICE_NS_SLOTS     4u
#define SJ_ICE_NS_LIMIT     5u
#define SJ_ICE_NS_RANGE     6u
#define SJ_ICE_NS_INDEX     7u

#define SJ_ICE_NS_STATE_ENABLED  (1u << 0)
#define SJ_ICE_NS_STATE_EPOCH(v) (((v) >> 16) & 0xFFFFu)

/* Key slots */
#define SJ_ICE_KEY_WRAP(w)   (0x080u + 4u * (w))
#define SJ_ICE_KEY_WRAP_WORDS 18u
#define SJ_ICE_KEY_LEN       0x0C8u
#define SJ_ICE_SLOT_CMD      0x0CCu
#define SJ_ICE_LOAD_STATUS   0x0D0u
#define SJ_ICE_ZERO_STATUS   0x0D4u
#define SJ_ICE_SLOT_SEL      0x0D8u
#define SJ_ICE_SLOT_STATE    0x0DCu

#define SJ_ICE_WRAPPED_XTS128 40u
#define SJ_ICE_WRAPPED_XTS256 72u

#define SJ_ICE_SLOT_CMD_SLOT(s)  ((s) & 0xFFu)
#define SJ_ICE_SLOT_CMD_XTS256   (1u << 8)
#define SJ_ICE_SLOT_CMD_LOAD     (1u << 12)
#define SJ_ICE_SLOT_CMD_ZEROIZE  (2u << 12)

#define SJ_ICE_LOAD_BUSY         (1u << 0)
#define SJ_ICE_LOAD_RESULT(v)    (((v) >> 4) & 0xFu)
#define SJ_ICE_LOAD_SLOT(v)      (((v) >> 8) & 0xFFu)

#define SJ_ICE_LOAD_OK         1u
#define SJ_ICE_LOAD_INTEGRITY  2u
#define SJ_ICE_LOAD_SAME_KEYS  3u
#define SJ_ICE_LOAD_SIZE       4u
#define SJ_ICE_LOAD_OCCUPIED   5u
#define SJ_ICE_LOAD_NO_KEK     6u
#define SJ_ICE_LOAD_ABORTED    7u
#define SJ_ICE_LOAD_SLOT_RANGE 8u

#define SJ_ICE_ZERO_BUSY       (1u << 0)
#define SJ_ICE_ZERO_DONE       (1u << 1)

#define SJ_ICE_SLOT_VALID      (1u << 0)
#define SJ_ICE_SLOT_CLOSING    (1u << 1)
#define SJ_ICE_SLOT_XTS256     (1u << 2)
#define SJ_ICE_SLOT_GEN(v)     (((v) >> 16) & 0xFFFFu)

/* Contexts and errors */
#define SJ_ICE_CTX_SEL       0x100u
#define SJ_ICE_CTX_STATE     0x104u
#define SJ_ICE_DESC_ERR      0x110u
#define SJ_ICE_GLOBAL_ERR    0x114u
#define SJ_ICE_CTX_ERR_PEND(w) (0x180u + 4u * (w))

#define SJ_ICE_CTX_BUSY        (1u << 0)
#define SJ_ICE_CTX_DIR_READ    (1u << 1)
#define SJ_ICE_CTX_PENDING     (1u << 2)
#define SJ_ICE_CTX_ERROR(v)    (((v) >> 8) & 0x1Fu)

#define SJ_ICE_DESC_ERR_VALID    (1u << 0)
#define SJ_ICE_DESC_ERR_CAUSE(v) (((v) >> 1) & 0x3u)
#define SJ_ICE_DESC_ERR_CTX(v)   (((v) >> 8) & 0xFFu)

/* Context error codes */
#define SJ_ICE_ERR_NS_DISABLED  1u
#define SJ_ICE_ERR_BLOCK_RANGE  2u
#define SJ_ICE_ERR_STEAL_SPLIT  3u
#define SJ_ICE_ERR_UNIT_RANGE   4u
#define SJ_ICE_ERR_UNALIGNED    5u
#define SJ_ICE_ERR_IDLE_CHUNK   7u
#define SJ_ICE_ERR_WRONG_DIR    8u
#define SJ_ICE_ERR_OVERRUN      9u
#define SJ_ICE_ERR_FRAMING      10u
#define SJ_ICE_ERR_SCOPE        11u
#define SJ_ICE_ERR_EPOCH        12u
#define SJ_ICE_ERR_SLOT         13u
#define SJ_ICE_ERR_UNIT_WRAP    15u

#endif
