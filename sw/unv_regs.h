#ifndef UNV_REGS_H
#define UNV_REGS_H

/* BAR0 CONTROLLER REGISTERS */
#define UNV_CAP            0x0000u /* 64 bit */
#define UNV_VS             0x0008u
#define UNV_INTMS          0x000Cu
#define UNV_INTMC          0x0010u
#define UNV_CC             0x0014u
#define UNV_CSTS           0x001Cu
#define UNV_NSSR           0x0020u
#define UNV_AQA            0x0024u
#define UNV_ASQ            0x0028u /* 64 bit, 4 KiB aligned */
#define UNV_ACQ            0x0030u /* 64 bit, 4 KiB aligned */

#define UNV_VS_2_0         0x00020000u
#define UNV_NSSR_MAGIC     0x4E564D65u /* "NVMe" */

/* CAP fields */
#define UNV_CAP_MQES(cap)   ((unsigned)((cap) & 0xFFFFu))
#define UNV_CAP_CQR         (1ull << 16)
#define UNV_CAP_AMS_WRR     (1ull << 17)
#define UNV_CAP_TO(cap)     ((unsigned)(((cap) >> 24) & 0xFFu)) /* 500 ms units */
#define UNV_CAP_DSTRD(cap)  ((unsigned)(((cap) >> 32) & 0xFu))
#define UNV_CAP_NSSRS       (1ull << 36)
#define UNV_CAP_CSS_NVM     (1ull << 37)
#define UNV_CAP_MPSMIN(cap) ((unsigned)(((cap) >> 48) & 0xFu))
#define UNV_CAP_MPSMAX(cap) ((unsigned)(((cap) >> 52) & 0xFu))

/* CC fields */
#define UNV_CC_EN            (1u << 0)
#define UNV_CC_CSS(x)        (((x) & 0x7u) << 4)
#define UNV_CC_MPS(x)        (((x) & 0xFu) << 7)
#define UNV_CC_AMS(x)        (((x) & 0x7u) << 11)
#define UNV_CC_SHN(x)        (((x) & 0x3u) << 14)
#define UNV_CC_IOSQES(x)     (((x) & 0xFu) << 16)
#define UNV_CC_IOCQES(x)     (((x) & 0xFu) << 20)
#define UNV_CC_AMS_RR        0u
#define UNV_CC_AMS_WRR       1u
#define UNV_CC_SHN_NORMAL    1u
#define UNV_CC_SHN_ABRUPT    2u

/* CSTS fields */
#define UNV_CSTS_RDY         (1u << 0)
#define UNV_CSTS_CFS         (1u << 1)
#define UNV_CSTS_SHST(csts)  (((csts) >> 2) & 0x3u)
#define UNV_CSTS_NSSRO       (1u << 4) /* write 1 to clear */
#define UNV_SHST_NORMAL      0u
#define UNV_SHST_OCCURRING   1u
#define UNV_SHST_COMPLETE    2u

/* AQA fields, entries minus one */
#define UNV_AQA_ASQS(x)      ((x) & 0xFFFu)
#define UNV_AQA_ACQS(x)      (((x) & 0xFFFu) << 16)

/* Doorbells, with the stride from CAP.DSTRD */
#define UNV_DB_BASE              0x1000u
#define UNV_SQ_TAIL_DB(qid, dstrd) (UNV_DB_BASE + (2u * (qid)) * (4u << (dstrd)))
#define UNV_CQ_HEAD_DB(qid, dstrd) (UNV_DB_BASE + (2u * (qid) + 1u) * (4u << (dstrd)))

/* MSI-X table and pending bits */
#define UNV_MSIX_TABLE           0x10000u
#define UNV_MSIX_PBA             0x11000u
#define UNV_MSIX_ENTRY(vector)   (UNV_MSIX_TABLE + 16u * (vector))
#define UNV_MSIX_ADDR_LO         0x0u
#define UNV_MSIX_ADDR_HI         0x4u
#define UNV_MSIX_DATA            0x8u
#define UNV_MSIX_CTRL            0xCu
#define UNV_MSIX_CTRL_MASK       (1u << 0)

/* FIRMWARE REGISTERS (AXI4-Lite, 32 bit) */
#define UNV_FW_VERSION       0x0000u
#define UNV_FW_IRQ_STATUS    0x0004u
#define UNV_FW_IRQ_ENABLE    0x0008u
#define UNV_FW_CTRL          0x000Cu
#define UNV_FW_CC_MIRROR     0x0010u
#define UNV_FW_CSTS_MIRROR   0x0014u
#define UNV_FW_GEN           0x0018u
#define UNV_FW_MBOX_STATUS   0x0020u
#define UNV_FW_MBOX_POP      0x0024u
#define UNV_FW_MBOX_HANDLE   0x0028u
#define UNV_FW_MBOX_SQID     0x002Cu
#define UNV_FW_MBOX_SQE      0x0040u /* 16 dwords */
#define UNV_FW_CPL_HANDLE    0x0080u
#define UNV_FW_CPL_DW0       0x0084u
#define UNV_FW_CPL_DW1       0x0088u
#define UNV_FW_CPL_STATUS    0x008Cu
#define UNV_FW_CPL_RESULT    0x0090u
#define UNV_FW_XFER_HANDLE   0x00A0u
#define UNV_FW_XFER_OFFSET   0x00A4u
#define UNV_FW_XFER_LEN      0x00A8u
#define UNV_FW_XFER_CTRL     0x00ACu
#define UNV_FW_XFER_STATUS   0x00B0u
#define UNV_FW_QCFG_QID      0x00C0u
#define UNV_FW_QCFG_BASE_LO  0x00C4u
#define UNV_FW_QCFG_BASE_HI  0x00C8u
#define UNV_FW_QCFG_SIZE     0x00CCu
#define UNV_FW_QCFG_ATTR     0x00D0u
#define UNV_FW_QCFG_CMD      0x00D4u
#define UNV_FW_QCFG_STATUS   0x00D8u
#define UNV_FW_EVT_STATUS    0x00E0u
#define UNV_FW_EVT_POP       0x00E4u
#define UNV_FW_EVT_DATA0     0x00E8u
#define UNV_FW_EVT_DATA1     0x00ECu
#define UNV_FW_FEAT_ARB      0x0100u
#define UNV_FW_FEAT_MDTS     0x0104u
#define UNV_FW_FEAT_COAL     0x0108u
#define UNV_FW_FEAT_CD       0x0110u /* five words, a bit a vector */
#define UNV_FW_BUF_QUOTA     0x0130u
#define UNV_FW_ERR_COUNT     0x0134u
#define UNV_FW_ERR_ADDR_LO   0x0138u
#define UNV_FW_ERR_ADDR_HI   0x013Cu
#define UNV_FW_BUILD         0x0140u
#define UNV_FW_FEAT_NQ       0x0144u
#define UNV_FW_FEAT_AEC      0x0148u
#define UNV_FW_ERRLOG_STATUS 0x0150u
#define UNV_FW_ERRLOG_POP    0x0154u
#define UNV_FW_ERRLOG_ID     0x0158u
#define UNV_FW_ERRLOG_STATUS_LOC 0x015Cu
#define UNV_FW_ERRLOG_LBA_LO 0x0160u
#define UNV_FW_ERRLOG_LBA_HI 0x0164u
#define UNV_FW_ERRLOG_NSID   0x0168u
#define UNV_FW_ERRLOG_TOTAL  0x016Cu
#define UNV_FW_AEN_PENDING   0x0170u
#define UNV_FW_AEN_DW0       0x0174u
#define UNV_FW_LBAF          0x0180u /* four formats, read-only */
#define UNV_FW_NS_TABLE      0x0400u /* 16 bytes a namespace */
#define UNV_FW_WINDOW        0x1000u /* the firmware chunk, 4 KiB */

#define UNV_FW_VERSION_VALUE 0x00010000u

/* FW_IRQ_STATUS and FW_IRQ_ENABLE bits */
#define UNV_FW_IRQ_MBOX      (1u << 0)
#define UNV_FW_IRQ_EVENT     (1u << 1)
#define UNV_FW_IRQ_XFER      (1u << 2)
#define UNV_FW_IRQ_QCFG      (1u << 3)
#define UNV_FW_IRQ_ERRLOG    (1u << 4)
#define UNV_FW_IRQ_AEN       (1u << 5)

/* FW_EVT_STATUS fields; writing UNV_FW_EVT_OVERFLOW clears it and the dropped count */
#define UNV_FW_EVT_COUNT(x)       ((x) & 0xFFFFu)
#define UNV_FW_EVT_DROPPED(x)     (((x) >> 16) & 0x7FFFu)
#define UNV_FW_EVT_OVERFLOW       (1u << 31)

/* FW_ERRLOG fields */
#define UNV_FW_ERRLOG_COUNT(x)    ((x) & 0x1Fu)
#define UNV_FW_ERRLOG_OVERFLOW    (1u << 31)
#define UNV_FW_ERRLOG_CID(x)      ((x) & 0xFFFFu)
#define UNV_FW_ERRLOG_SQID(x)     (((x) >> 16) & 0xFFu)
#define UNV_FW_ERRLOG_VALID       (1u << 31)
#define UNV_FW_ERRLOG_SC(x)       ((x) & 0x7FFFu)
#define UNV_FW_ERRLOG_LOC(x)      (((x) >> 16) & 0xFFFFu)

/* FW_AEN_PENDING bits and the information field of AEN_DW0 */
#define UNV_FW_AEN_DB_REG    (1u << 0) /* information 00h */
#define UNV_FW_AEN_DB_VALUE  (1u << 1) /* information 01h */
#define UNV_FW_AEN_INTERNAL  (1u << 2) /* information 03h */

/* FW_FEAT_NQ fields, 0's based */
#define UNV_FW_NQ_SQ(x)      ((x) & 0xFFFFu)
#define UNV_FW_NQ_CQ(x)      (((x) & 0xFFFFu) << 16)

/* FW_NS_TABLE format field */
#define UNV_FW_NS_ACTIVE     (1u << 0)
#define UNV_FW_NS_LBA4K      (1u << 1)
#define UNV_FW_NS_MS8        (1u << 2)
#define UNV_FW_NS_EXT        (1u << 3)
#define UNV_FW_NS_PIT(x)     (((x) & 0x3u) << 4)
#define UNV_FW_NS_LBAF_OFF   0xCu /* read-only LBAF index, bits 1:0 */

/* FW_FEAT_COAL fields */
#define UNV_FW_COAL_THR(x)   ((x) & 0xFFu)          /* CQEs, 0's based */
#define UNV_FW_COAL_TIME(x)  (((x) & 0xFFu) << 8)   /* 100 us units */

/* FW_QCFG_CMD operations */
#define UNV_QOP_CREATE_SQ    1u
#define UNV_QOP_CREATE_CQ    2u
#define UNV_QOP_DELETE_SQ    3u
#define UNV_QOP_DELETE_CQ    4u

/* FW_QCFG_STATUS bits; error is set together with done */
#define UNV_FW_QCFG_BUSY     (1u << 0)
#define UNV_FW_QCFG_DONE     (1u << 1)
#define UNV_FW_QCFG_ERROR    (1u << 2)

/* Event kinds in the firmware event queue */
#define UNV_EVT_DB_SQ_TAIL   1u  /* tail at or beyond the SQ size */
#define UNV_EVT_DB_CQ_HEAD   2u  /* head beyond the entries posted */
#define UNV_EVT_DB_NO_QUEUE  3u  /* doorbell of a queue that does not exist */
#define UNV_EVT_FETCH_ERR    4u  /* SQE read error, CSTS.CFS set */
#define UNV_EVT_HWRITE_ERR   5u  /* host write response error */
#define UNV_EVT_STALE        6u  /* firmware handle of an old generation */
#define UNV_EVT_CC_ENABLE    7u
#define UNV_EVT_CC_DISABLE   8u
#define UNV_EVT_SHUTDOWN     9u
#define UNV_EVT_NSSR         10u
#define UNV_EVT_FLR          11u
#define UNV_EVT_LIST_ERR     12u /* reserved, never raised: a list read error ends the command with 0/04h */

#endif
