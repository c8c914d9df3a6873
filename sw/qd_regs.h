/* Quantock-D2D register map */

#ifndef QD_REGS_H
#define QD_REGS_H

#define QD_REG_ID                0x000u
#define QD_REG_LINK_CTRL         0x004u
#define QD_REG_LINK_STATUS       0x008u
#define QD_REG_REPLAY_TIMEOUT    0x00Cu
#define QD_REG_RETRAIN_LIMIT     0x010u
#define QD_REG_ARB_WEIGHT_PROTO  0x014u
#define QD_REG_ARB_WEIGHT_COH    0x018u
#define QD_REG_LP_CTRL           0x020u
#define QD_REG_LP_IDLE           0x024u
#define QD_REG_LP_DRAIN          0x028u
#define QD_REG_LP_STATUS         0x02Cu
#define QD_REG_CNT_CRC_ERR_H0    0x040u
#define QD_REG_CNT_CRC_ERR_H1    0x044u
#define QD_REG_CNT_NAK_SENT      0x048u
#define QD_REG_CNT_NAK_RCVD      0x04Cu
#define QD_REG_CNT_REPLAY        0x050u
#define QD_REG_CNT_TIMER         0x054u
#define QD_REG_CNT_RETRAIN       0x058u
#define QD_REG_CNT_LINK_RESET    0x05Cu
#define QD_REG_CNT_PROTO_ERR     0x060u
#define QD_REG_CNT_RB_CORR       0x064u
#define QD_REG_IRQ_STATUS        0x080u
#define QD_REG_IRQ_ENABLE        0x084u

/* Tag path */
#define QD_REG_TAG_CTRL          0x100u
#define QD_REG_TAG_PROT_BASE     0x104u
#define QD_REG_TAG_PROT_LIMIT    0x108u
#define QD_REG_TAG_CARVE_BASE    0x10Cu
#define QD_REG_TAG_RANGE_BASE    0x110u
#define QD_REG_TAG_RANGE_LIMIT   0x114u
#define QD_REG_TAG_RANGE_CMD     0x118u
#define QD_REG_TAG_RANGE_STATUS  0x11Cu
#define QD_REG_FAULT_COUNT       0x120u
#define QD_REG_FAULT_OVERFLOW    0x124u
#define QD_REG_FAULT_ADDR_LO     0x128u
#define QD_REG_FAULT_ADDR_HI     0x12Cu
#define QD_REG_FAULT_INFO        0x130u
#define QD_REG_FAULT_INFO2       0x134u
#define QD_REG_FAULT_POP         0x138u
#define QD_REG_CNT_TAG_MISM      0x140u
#define QD_REG_CNT_TAG_CORR      0x144u
#define QD_REG_CNT_TAG_UNCORR    0x148u
#define QD_REG_CNT_TAG_BADOP     0x14Cu
#define QD_REG_CNT_TL_READ       0x150u
#define QD_REG_CNT_TL_WRITE      0x154u
#define QD_REG_TAG_DAMAGED       0x158u

/* ID */
#define QD_ID_CODE_SHIFT         16u
#define QD_ID_CODE               0x0D2Du
#define QD_ID_VERSION_SHIFT      8u
#define QD_ID_ROLE_HOME          (1u << 0)

/* LINK_CTRL */
#define QD_LINK_CTRL_RETRAIN     (1u << 0)
#define QD_LINK_CTRL_LINK_RESET  (1u << 1)

/* LP_CTRL */
#define QD_LP_CTRL_REQUEST       (1u << 0)
#define QD_LP_CTRL_WAKE          (1u << 1)

/* LP_STATUS */
#define QD_LP_STATUS_RESULT_MASK  0x7u
#define QD_LP_STATUS_DRAINING     (1u << 8)
#define QD_LP_STATUS_LOW_POWER    (1u << 9)
#define QD_LP_NONE      0u
#define QD_LP_ENTERED   1u
#define QD_LP_REFUSED   2u
#define QD_LP_TIMEOUT   3u
#define QD_LP_PORT      4u
#define QD_LP_PEER      5u
#define QD_LP_WOKEN     6u

/* LINK_STATUS */
#define QD_LINK_STATUS_STATE_MASK   0xFu
#define QD_LINK_STATUS_UP           (1u << 4)
#define QD_LINK_STATUS_X8           (1u << 5)
#define QD_LINK_STATUS_EPOCH_SHIFT  8u
#define QD_LINK_STATUS_FATAL_SHIFT  12u

/* Link states */
#define QD_LS_RESET     0u
#define QD_LS_PARAM     1u
#define QD_LS_RESYNC    2u
#define QD_LS_ACTIVE    3u
#define QD_LS_RETRAIN   4u
#define QD_LS_LP_DRAIN  5u
#define QD_LS_LP        6u
#define QD_LS_LRESET    7u

/* Fatal causes */
#define QD_FATAL_NONE        0u
#define QD_FATAL_RB_UNCORR   1u
#define QD_FATAL_ENCODING    2u
#define QD_FATAL_CRD_OVF     3u
#define QD_FATAL_RETRAIN     4u
#define QD_FATAL_PEER_RESET  5u
#define QD_FATAL_PEER_ERROR  6u
#define QD_FATAL_CONFIG      7u

/* IRQ_STATUS and IRQ_ENABLE */
#define QD_IRQ_FATAL       (1u << 0)
#define QD_IRQ_LINK_RESET  (1u << 1)
#define QD_IRQ_RETRAIN     (1u << 2)
#define QD_IRQ_RB_CORR     (1u << 3)
#define QD_IRQ_LINK_UP     (1u << 4)
#define QD_IRQ_LP          (1u << 5)
#define QD_IRQ_FAULT       (1u << 8)
#define QD_IRQ_FAULT_LOST  (1u << 9)
#define QD_IRQ_TAG_CORR    (1u << 10)
#define QD_IRQ_TAG_UNCORR  (1u << 11)
#define QD_IRQ_RANGE_DONE  (1u << 12)
#define QD_IRQ_TABLE_FULL  (1u << 13)

/* TAG_CTRL */
#define QD_TAG_CTRL_ENABLE  (1u << 0)
#define QD_TAG_CTRL_SYNC    (1u << 1)

/* Range registers hold byte address bits 47:16 */
#define QD_TAG_RANGE_SHIFT  16u

/* TAG_RANGE_CMD and TAG_RANGE_STATUS */
#define QD_ROP_FLUSH             1u
#define QD_ROP_INVALIDATE        2u
#define QD_ROP_FLUSH_INVALIDATE  3u
#define QD_TAG_RANGE_BUSY        (1u << 0)
#define QD_TAG_RANGE_DONE        (1u << 1)
#define QD_TAG_RANGE_DAMAGED_SHIFT  8u
#define QD_TAG_RANGE_DAMAGED_MASK   0x1Fu

/* TAG_DAMAGED */
#define QD_TAG_DAMAGED_MASK      0x1Fu

/* Oldest fault record */
#define QD_FAULT_ADDR_LO_LINE_MASK  0xFFFFFFC0u
#define QD_FAULT_ADDR_LO_GFAIL_MASK 0xFu
#define QD_FAULT_ADDR_HI_MASK       0xFFFFu
#define QD_FAULT_INFO_ID_MASK       0xFFu
#define QD_FAULT_INFO_PTAG_SHIFT    8u
#define QD_FAULT_INFO_ATAG_SHIFT    12u
#define QD_FAULT_INFO_OPCODE_SHIFT  28u
#define QD_FAULT_INFO2_TAGOP_MASK   0x3u
#define QD_FAULT_INFO2_SYNC         (1u << 2)
#define QD_FAULT_INFO2_UNCORR       (1u << 3)
#define QD_FAULT_INFO2_CACHE        (1u << 4)
#define QD_FAULT_INFO2_SET_ONLY     (1u << 5)
#define QD_FAULT_INFO2_NOT_HELD     (1u << 6)
#define QD_FAULT_INFO2_WORDS_SHIFT  8u
#define QD_FAULT_INFO2_WORDS_MASK   0xFFu

#endif
