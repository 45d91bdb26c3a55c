#ifndef MDK_REGS_H
#define MDK_REGS_H

#include <stdint.h>

#define MDK_ID_VALUE 0x4d444b10u
#define MDK_ID_NAME(id) (((id) >> 8) & 0xffffffu)
#define MDK_ID_MAJOR(id) (((id) >> 4) & 0xfu)
#define MDK_ID_MINOR(id) ((id) & 0xfu)

/* identification and control */
#define MDK_REG_ID 0x000u
#define MDK_REG_BUILD 0x004u
#define MDK_REG_CTRL 0x008u
#define MDK_REG_STATUS 0x00cu
#define MDK_REG_CMD 0x010u
#define MDK_REG_CHUNK_SIZE 0x014u
#define MDK_REG_UNDET_PROFILE 0x018u
#define MDK_REG_ADAPTER_SEL 0x01cu
#define MDK_REG_IRQ_STATUS 0x020u
#define MDK_REG_IRQ_ENABLE 0x024u
#define MDK_REG_IRQ_COUNT 0x028u
#define MDK_REG_IRQ_TIMEOUT 0x02cu
#define MDK_REG_SCRUB_CTRL 0x030u
#define MDK_SCRUB_ENABLE (1u << 0)
#define MDK_SCRUB_INTERVAL_SHIFT 16

/* read structure */
#define MDK_REG_RS_COUNT 0x040u
#define MDK_REG_RS_SEG(s) (0x044u + 4u * (s))
#define MDK_RS_LEN_SHIFT 0
#define MDK_RS_TYPE_SHIFT 12
#define MDK_SEG_TEMPLATE 0u
#define MDK_SEG_INDEX 1u
#define MDK_SEG_UMI 2u
#define MDK_SEG_SKIP 3u

/* profile p, words 0 and 1 */
#define MDK_REG_PROFILE0(p) (0x080u + 8u * (p))
#define MDK_REG_PROFILE1(p) (0x084u + 8u * (p))
#define MDK_PF0_K_SHIFT 0
#define MDK_PF0_QMEAN_SHIFT 8
#define MDK_PF0_NOCALL_SHIFT 16
#define MDK_PF1_MINLEN_SHIFT 0
#define MDK_PF1_MASK_SHIFT 16
#define MDK_PF1_ACTION_SHIFT 24
#define MDK_ACTION_DROP 0u
#define MDK_ACTION_FLAG 1u
#define MDK_ACTION_UNDET 2u

/* adapter a, three words */
#define MDK_REG_ADAPTER_LO(a) (0x100u + 16u * (a))
#define MDK_REG_ADAPTER_HI(a) (0x104u + 16u * (a))
#define MDK_REG_ADAPTER_CFG(a) (0x108u + 16u * (a))
#define MDK_AD_LEN_SHIFT 0
#define MDK_AD_MINOV_SHIFT 8
#define MDK_AD_RATE_SHIFT 16

/* rings: completion, event, free */
#define MDK_RING_CPL 0u
#define MDK_RING_EVT 1u
#define MDK_RING_FREE 2u
#define MDK_REG_RING_BASE_LO(r) (0x140u + 32u * (r))
#define MDK_REG_RING_BASE_HI(r) (0x144u + 32u * (r))
#define MDK_REG_RING_SIZE(r) (0x148u + 32u * (r))
#define MDK_REG_RING_PROD(r) (0x14cu + 32u * (r))
#define MDK_REG_RING_CONS(r) (0x150u + 32u * (r))

/* global counters */
#define MDK_REG_RECORDS_IN 0x1a0u
#define MDK_REG_MALFORMED 0x1a4u
#define MDK_REG_DELIVERED 0x1a8u
#define MDK_REG_DROPPED 0x1acu
#define MDK_REG_QUARANTINED 0x1b0u

/* error log */
#define MDK_REG_ERRLOG_STATUS 0x1c0u
#define MDK_REG_ERRLOG_ENTRY 0x1c4u
#define MDK_REG_ERRLOG_SEQ 0x1c8u
#define MDK_REG_ERRLOG_POP 0x1ccu
#define MDK_ERRLOG_ENTRIES(status) ((status) & 0x1fu)
#define MDK_ERRLOG_OVERFLOW(status) ((status) >> 16)
#define MDK_ERRLOG_SOURCE(entry) ((entry) & 0x1fu)
#define MDK_ERRLOG_INDEX(entry) ((entry) >> 16)
#define MDK_ERR_RECORD_STORE 1u
#define MDK_ERR_INDEX_BYTES 2u
#define MDK_ERR_TEMPLATE_BYTES 3u
#define MDK_ERR_BARCODE_BUCKET 4u
#define MDK_ERR_PAIR_BUCKET 5u
#define MDK_ERR_REWRITE_OUTPUT 6u
#define MDK_ERR_CONTEXT 7u
#define MDK_ERR_COUNTER 8u
#define MDK_ERR_WRITE_BUFFER 9u
#define MDK_ERR_TRACKER 10u
#define MDK_ERR_PREFETCH 11u
#define MDK_ERR_FREE_ENTRY 12u
#define MDK_ERR_WRITE_RESPONSE 13u
#define MDK_ERR_READ_RESPONSE 14u
#define MDK_ERR_SPACE_SAVING 15u
#define MDK_ERR_RING_ENTRY 16u
#define MDK_ERR_KEY_QUEUE 17u
#define MDK_ERR_WRITE_QUEUE 18u
#define MDK_ERR_BURST_FLAGS 19u
#define MDK_ERR_RING_QUEUE 20u
#define MDK_REG_WRITE_ERROR_ADDR_LO 0x1d0u
#define MDK_REG_WRITE_ERROR_ADDR_HI 0x1d4u

/* table window */
#define MDK_REG_TBL_SEL 0x200u
#define MDK_REG_TBL_INDEX 0x204u
#define MDK_REG_TBL_CMD 0x208u
#define MDK_REG_TBL_STATUS 0x20cu
#define MDK_REG_TBL_DATA(w) (0x220u + 4u * (w))
#define MDK_TBL_BC1A 0u
#define MDK_TBL_BC1B 1u
#define MDK_TBL_BC2A 2u
#define MDK_TBL_BC2B 3u
#define MDK_TBL_PAIR 4u
#define MDK_TBL_SPACE_SAVING 5u
#define MDK_TBL_CMD_READ 1u
#define MDK_TBL_CMD_WRITE 2u
#define MDK_TBL_ST_BUSY (1u << 0)
#define MDK_TBL_ST_PARITY (1u << 1)

/* bits */
#define MDK_CTRL_RUN (1u << 0)
#define MDK_ST_SWEEP_DONE (1u << 0)
#define MDK_ST_IDLE (1u << 1)
#define MDK_ST_QUIESCENT (1u << 2)
#define MDK_ST_DELIVERY_STOPPED (1u << 3)
#define MDK_ST_PREFETCH_STOPPED (1u << 4)
#define MDK_ST_DRAIN_BUSY (1u << 5)
#define MDK_ST_FLUSH_BUSY (1u << 6)
#define MDK_ST_TBL_BUSY (1u << 7)
#define MDK_CMD_DRAIN (1u << 0)
#define MDK_CMD_FLUSH (1u << 1)
#define MDK_CMD_RESUME (1u << 2)
#define MDK_CMD_SS_CLEAR (1u << 3)
#define MDK_CHUNK_4K 0u
#define MDK_CHUNK_16K 1u
#define MDK_CHUNK_64K 2u
#define MDK_IRQ_CPL (1u << 0)
#define MDK_IRQ_EVT (1u << 1)
#define MDK_IRQ_ERRLOG (1u << 2)
#define MDK_IRQ_WRITE_ERROR (1u << 3)
#define MDK_IRQ_READ_ERROR (1u << 4)
#define MDK_IRQ_MALFORMED (1u << 5)

/* ring entries */
#define MDK_RING_PHASE (1u << 31)
#define MDK_CPLF_CORRUPT (1u << 0)
#define MDK_CPLF_WRITE_ERROR (1u << 1)
#define MDK_CPLF_RETURNED (1u << 2)
#define MDK_CPLF_DATA_PARITY (1u << 3)
#define MDK_CPLF_ENTRY_PARITY (1u << 4)
#define MDK_EVT_ENTRY_PARITY (1u << 24)
#define MDK_EVT_COUNTERS 0x01u
#define MDK_EVT_COUNTERS_SUSPECT 0x02u
#define MDK_EVT_DRAIN_DONE 0x03u
#define MDK_EVT_WRITE_ERROR 0x04u
#define MDK_EVT_FREE_CORRUPT 0x05u
#define MDK_EVT_FREE_BAD 0x06u

struct mdk_ring_entry {
  uint32_t word[4];
};

/* record header */
#define MDK_MAGIC 0x4du
#define MDK_VERSION 0x01u
#define MDK_HDR_BASES 2u
#define MDK_HDR_READ_ID 4u
#define MDK_HDR_CTX 12u
#define MDK_HDR_OUTCOME 14u
#define MDK_HDR_PROFILE 15u
#define MDK_HDR_LEN0 16u
#define MDK_HDR_LEN1 18u
#define MDK_HDR_UMI 20u
#define MDK_OUT_DELIVERED 0u
#define MDK_OUT_FLAGGED 1u
#define MDK_OUT_DROPPED 2u
#define MDK_OUT_QUARANTINED 3u

/* hash mixes */
#define MDK_BC_MULT0 0x9e3u
#define MDK_BC_MULT1 0x5a7u
#define MDK_PAIR_MULT0 0x2c9277u
#define MDK_PAIR_MULT1 0x1a3e5bu

#endif
