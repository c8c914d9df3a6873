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

/* IRQ_STATUS and IRQ_ENABLE */
#define QD_IRQ_FATAL       (1u << 0)
#define QD_IRQ_LINK_RESET  (1u << 1)
#define QD_IRQ_RETRAIN     (1u << 2)
#define QD_IRQ_RB_CORR     (1u << 3)
#define QD_IRQ_LINK_UP     (1u << 4)
#define QD_IRQ_LP          (1u << 5)

#endif
