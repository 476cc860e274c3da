#ifndef BLN_RDT_REGS_H
#define BLN_RDT_REGS_H

#include <stdint.h>

/* register offsets */
#define BLN_REG_ID              0x000u
#define BLN_REG_CTRL            0x004u
#define BLN_REG_STATUS          0x008u
#define BLN_REG_ERROR           0x00Cu
#define BLN_REG_LOCAL_ID        0x010u
#define BLN_REG_INCARNATION     0x014u
#define BLN_REG_UNSCHED_BYTES   0x018u
#define BLN_REG_GRANT_WINDOW    0x01Cu
#define BLN_REG_GRANT_QUANTUM   0x020u
#define BLN_REG_PRIO_SPLIT      0x024u
#define BLN_REG_CUTOFF(i)       (0x028u + 4u * (uint32_t)(i))
#define BLN_REG_INBOUND_LIMIT   0x044u
#define BLN_REG_DATA_GAP        0x048u
#define BLN_REG_TICK_CYCLES     0x04Cu
#define BLN_REG_RESEND_TIMEOUT  0x050u
#define BLN_REG_RESEND_ROUNDS   0x054u
#define BLN_REG_PROBE_TIMEOUT   0x058u
#define BLN_REG_PROBE_LIMIT     0x05Cu
#define BLN_REG_BACKOFF         0x060u
#define BLN_REG_BUSY_LIMIT      0x064u
#define BLN_REG_TOMBSTONE       0x068u
#define BLN_REG_HOLE_TIMEOUT    0x06Cu
#define BLN_REG_CMD_BASE_LO     0x080u
#define BLN_REG_CMD_BASE_HI     0x084u
#define BLN_REG_CMD_SIZE        0x088u
#define BLN_REG_CMD_PROD        0x08Cu
#define BLN_REG_CMD_CONS        0x090u
#define BLN_REG_CPL_BASE_LO     0x0A0u
#define BLN_REG_CPL_BASE_HI     0x0A4u
#define BLN_REG_CPL_SIZE        0x0A8u
#define BLN_REG_CPL_PROD        0x0ACu
#define BLN_REG_CPL_CONS        0x0B0u
#define BLN_REG_IRQ_ENABLE      0x0C0u
#define BLN_REG_IRQ_STATUS      0x0C4u
#define BLN_REG_IRQ_THRESHOLD   0x0C8u

/* counters, 32 bits, wrapping */
#define BLN_REG_RX_HEADERS      0x100u
#define BLN_REG_TX_HEADERS      0x104u
#define BLN_REG_RX_DELIVERED    0x108u
#define BLN_REG_TX_COMPLETED    0x10Cu
#define BLN_REG_BUSY_SENT       0x110u
#define BLN_REG_DATA_DROPPED    0x114u
#define BLN_REG_CTRL_DROPPED    0x118u
#define BLN_REG_RETRANSMITTED   0x11Cu
#define BLN_REG_INC_MISMATCH    0x120u
#define BLN_REG_STALE_INC       0x124u
#define BLN_REG_BAD_COMMAND     0x128u
#define BLN_REG_MALFORMED(i)    (0x140u + 4u * (uint32_t)(i))

/* malformed header reasons */
#define BLN_MALF_VERSION        0u
#define BLN_MALF_TYPE           1u
#define BLN_MALF_ENDPOINT       2u
#define BLN_MALF_MSG_LEN        3u
#define BLN_MALF_OFFSET         4u
#define BLN_MALF_PAYLOAD_LEN    5u
#define BLN_MALF_GRANT          6u
#define BLN_MALF_RANGE          7u
#define BLN_MALF_FLAGS          8u
#define BLN_MALF_CODE           9u
#define BLN_MALF_COUNT          10u

/* fields */
#define BLN_ID_VALUE                    0x424C4E01u

#define BLN_CTRL_ENABLE_SHIFT           0u
#define BLN_CTRL_ENABLE_MASK            0x00000001u

#define BLN_STATUS_INIT_DONE_SHIFT      0u
#define BLN_STATUS_INIT_DONE_MASK       0x00000001u
#define BLN_STATUS_IDLE_SHIFT           1u
#define BLN_STATUS_IDLE_MASK            0x00000002u

#define BLN_ERROR_CMD_READ_ERR_SHIFT    0u
#define BLN_ERROR_CMD_READ_ERR_MASK     0x00000001u
#define BLN_ERROR_CPL_WRITE_ERR_SHIFT   1u
#define BLN_ERROR_CPL_WRITE_ERR_MASK    0x00000002u
#define BLN_ERROR_BAD_COMMAND_SHIFT     2u
#define BLN_ERROR_BAD_COMMAND_MASK      0x00000004u

#define BLN_LOCAL_ID_MASK               0x000003FFu
#define BLN_INCARNATION_MASK            0x0000FFFFu
#define BLN_BYTES_MASK                  0x001FFFFFu
#define BLN_PRIO_SPLIT_MASK             0x00000007u
#define BLN_INBOUND_LIMIT_MASK          0x000007FFu
#define BLN_DATA_GAP_MASK               0x0000000Fu
#define BLN_TICK_CYCLES_MASK            0x0000FFFFu
#define BLN_TICKS_MASK                  0x00007FFFu
#define BLN_ROUNDS_MASK                 0x000000FFu

#define BLN_RING_BASE_LO_MASK           0xFFFFFFE0u
#define BLN_RING_SIZE_MASK              0x0000001Fu
#define BLN_RING_SIZE_MIN               4u
#define BLN_RING_SIZE_MAX               16u

#define BLN_IRQ_CPL_SHIFT               0u
#define BLN_IRQ_CPL_MASK                0x00000001u
#define BLN_IRQ_ERROR_SHIFT             1u
#define BLN_IRQ_ERROR_MASK              0x00000002u
#define BLN_IRQ_THRESHOLD_MASK          0x0000FFFFu

/* reset values */
#define BLN_RESET_UNSCHED_BYTES         98304u
#define BLN_RESET_GRANT_WINDOW          98304u
#define BLN_RESET_GRANT_QUANTUM         16384u
#define BLN_RESET_PRIO_SPLIT            4u
#define BLN_RESET_CUTOFF_0              1024u
#define BLN_RESET_CUTOFF_1              8192u
#define BLN_RESET_CUTOFF_2              65536u
#define BLN_RESET_CUTOFF_3_TO_6         1048576u
#define BLN_RESET_INBOUND_LIMIT         1024u
#define BLN_RESET_DATA_GAP              2u
#define BLN_RESET_TICK_CYCLES           107u
#define BLN_RESET_RESEND_TIMEOUT        100u
#define BLN_RESET_RESEND_ROUNDS         8u
#define BLN_RESET_PROBE_TIMEOUT         15u
#define BLN_RESET_PROBE_LIMIT           8u
#define BLN_RESET_BACKOFF               10u
#define BLN_RESET_BUSY_LIMIT            16u
#define BLN_RESET_TOMBSTONE             368u
#define BLN_RESET_HOLE_TIMEOUT          384u
#define BLN_RESET_IRQ_THRESHOLD         1u

/* limits */
#define BLN_MAX_MSG_BYTES               1048576u
#define BLN_ENDPOINTS                   1024u

/* completion status and kind */
#define BLN_ST_OK                       0u
#define BLN_ST_TIMEOUT                  1u
#define BLN_ST_PEER_ABORTED             2u
#define BLN_ST_PEER_RESET               3u
#define BLN_ST_NO_ROOM                  4u
#define BLN_ST_BAD_COMMAND              6u

#define BLN_CPL_KIND_TX                 1u
#define BLN_CPL_KIND_RX                 2u

/* ring entries, 32 bytes, little-endian */
#define BLN_RING_ENTRY_BYTES            32u

struct bln_cmd_entry {
    uint64_t addr;
    uint32_t length;
    uint16_t dst_id;
    uint16_t flags;
    uint64_t cookie;
    uint64_t reserved;
};

struct bln_cpl_entry {
    uint64_t cookie;
    uint32_t msn;
    uint16_t peer_id;
    uint16_t reserved0;
    uint32_t msg_len;
    uint8_t kind;
    uint8_t status;
    uint16_t peer_inc;
    uint8_t reserved1[7];
    uint8_t phase;
};

/* the phase bit is bit 7 of the last byte: 1 on the first pass, inverted on each later pass */
#define BLN_CPL_PHASE_MASK              0x80u

#define BLN_CMD_OFFSET_ADDR             0u
#define BLN_CMD_OFFSET_LENGTH           8u
#define BLN_CMD_OFFSET_DST_ID           12u
#define BLN_CMD_OFFSET_FLAGS            14u
#define BLN_CMD_OFFSET_COOKIE           16u

#define BLN_CPL_OFFSET_COOKIE           0u
#define BLN_CPL_OFFSET_MSN              8u
#define BLN_CPL_OFFSET_PEER_ID          12u
#define BLN_CPL_OFFSET_MSG_LEN          16u
#define BLN_CPL_OFFSET_KIND             20u
#define BLN_CPL_OFFSET_STATUS           21u
#define BLN_CPL_OFFSET_PEER_INC         22u
#define BLN_CPL_OFFSET_PHASE            31u

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct bln_cmd_entry) == BLN_RING_ENTRY_BYTES, "command entry size");
_Static_assert(sizeof(struct bln_cpl_entry) == BLN_RING_ENTRY_BYTES, "completion entry size");
#endif

#endif
