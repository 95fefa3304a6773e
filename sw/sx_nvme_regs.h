/* Register offsets and fields of the Sanxenxo-NVMe controller. */
#ifndef SX_NVME_REGS_H
#define SX_NVME_REGS_H

/* BAR0 */
#define SX_BAR_CAP            0x0000u
#define SX_BAR_VS             0x0008u
#define SX_BAR_INTMS          0x000Cu
#define SX_BAR_INTMC          0x0010u
#define SX_BAR_CC             0x0014u
#define SX_BAR_CSTS           0x001Cu
#define SX_BAR_AQA            0x0024u
#define SX_BAR_ASQ            0x0028u
#define SX_BAR_ACQ            0x0030u
#define SX_BAR_DOORBELL       0x1000u
#define SX_BAR_MSIX_TABLE     0x4000u
#define SX_BAR_MSIX_PBA       0x6000u

#define SX_BAR_SQ_TAIL(q, dstrd) (SX_BAR_DOORBELL + ((2u * (q)) << (2u + (dstrd))))
#define SX_BAR_CQ_HEAD(q, dstrd) (SX_BAR_DOORBELL + ((2u * (q) + 1u) << (2u + (dstrd))))
#define SX_BAR_MSIX_ENTRY(v)     (SX_BAR_MSIX_TABLE + 16u * (v))

/* CAP */
#define SX_CAP_MQES_MASK      0xFFFFull
#define SX_CAP_CQR            (1ull << 16)
#define SX_CAP_AMS_SHIFT      17
#define SX_CAP_AMS_WRR        (1ull << 17)
#define SX_CAP_TO_SHIFT       24
#define SX_CAP_DSTRD_SHIFT    32
#define SX_CAP_CSS_NVM        (1ull << 37)
#define SX_CAP_MPSMIN_SHIFT   48
#define SX_CAP_MPSMAX_SHIFT   52

/* CC */
#define SX_CC_EN              (1u << 0)
#define SX_CC_CSS_SHIFT       4
#define SX_CC_MPS_SHIFT       7
#define SX_CC_AMS_SHIFT       11
#define SX_CC_AMS_MASK        (7u << SX_CC_AMS_SHIFT)
#define SX_CC_AMS_RR          0u
#define SX_CC_AMS_WRR         1u
#define SX_CC_SHN_SHIFT       14
#define SX_CC_SHN_MASK        (3u << SX_CC_SHN_SHIFT)
#define SX_CC_IOSQES_SHIFT    16
#define SX_CC_IOCQES_SHIFT    20

/* CSTS */
#define SX_CSTS_RDY           (1u << 0)
#define SX_CSTS_CFS           (1u << 1)
#define SX_CSTS_SHST_SHIFT    2
#define SX_CSTS_SHST_MASK     (3u << SX_CSTS_SHST_SHIFT)

/* AQA */
#define SX_AQA_ASQS_SHIFT     0
#define SX_AQA_ACQS_SHIFT     16

/* MSI-X table entry */
#define SX_MSIX_ADDR_LO       0x0u
#define SX_MSIX_ADDR_HI       0x4u
#define SX_MSIX_DATA          0x8u
#define SX_MSIX_CTRL          0xCu
#define SX_MSIX_CTRL_MASK     (1u << 0)

/* Firmware AXI4-Lite registers */
#define SX_FW_STATUS          0x000u
#define SX_FW_IRQ_EN          0x004u
#define SX_FW_CTRL            0x008u
#define SX_FW_CC              0x00Cu
#define SX_FW_EVENT           0x010u
#define SX_FW_EVENT_LOST      0x014u
#define SX_FW_FN_PENDING      0x018u  /* client build */
#define SX_FW_EVENT_COUNT     0x01Cu  /* client build */
#define SX_FW_MBX_HEAD        0x020u
#define SX_FW_MBX_POP         0x024u
#define SX_FW_MBX_DW0         0x028u
#define SX_FW_MBX_ANSWER      0x02Cu
#define SX_FW_MBX_PARK        0x030u
#define SX_FW_MBX_SQE(dword)  (0x040u + 4u * (dword))
#define SX_FW_CFG_CAP         0x100u
#define SX_FW_CFG_MDTS        0x104u
#define SX_FW_CFG_ARB         0x108u
#define SX_FW_CFG_COAL        0x10Cu
#define SX_FW_CFG_TICK        0x110u
#define SX_FW_CFG_SGL         0x114u
#define SX_FW_CFG_IV_CD(k)    (0x120u + 4u * (k))
#define SX_FW_HMB_CTRL        0x180u
#define SX_FW_HMB_LIST_LO     0x184u
#define SX_FW_HMB_LIST_HI     0x188u
#define SX_FW_HMB_COUNT       0x18Cu
#define SX_FW_HMB_PAGE        0x190u
#define SX_FW_NS_SIZE_LO(n)   (0x200u + 16u * (n))
#define SX_FW_NS_SIZE_HI(n)   (0x204u + 16u * (n))
#define SX_FW_NS_FORMAT(n)    (0x208u + 16u * (n))

/* FW_STATUS */
#define SX_FW_STATUS_EVENT    (1u << 0)
#define SX_FW_STATUS_MBX      (1u << 1)
#define SX_FW_STATUS_ENABLE   (1u << 2)
#define SX_FW_STATUS_SHUTDOWN (1u << 3)
#define SX_FW_STATUS_MBX_COUNT_SHIFT 4
#define SX_FW_STATUS_DRAIN    (1u << 6)
#define SX_FW_STATUS_VF       (1u << 7)  /* client build: a VF waits for firmware */

/* FW_IRQ_EN takes the FW_STATUS bit masks above, except the mailbox count */

/* FW_CTRL */
#define SX_FW_CTRL_ENABLE_ACK (1u << 0)
#define SX_FW_CTRL_DRAIN_ACK  (1u << 1)
#define SX_FW_CTRL_FLUSH_ACK  (1u << 2)
#define SX_FW_CTRL_FATAL      (1u << 3)  /* client build: set CSTS.CFS */

/* FW_EVENT */
#define SX_FW_EVENT_VALID     (1u << 31)
#define SX_FW_EVENT_FN(r)     (((r) >> 28) & 0x7u)
#define SX_FW_EVENT_CODE(r)   (((r) >> 24) & 0xFu)
#define SX_FW_EVENT_DETAIL    (1u << 23)
#define SX_FW_EVENT_QID(r)    (((r) >> 16) & 0x7Fu)
#define SX_FW_EVENT_INFO(r)   ((r) & 0xFFFFu)

#define SX_EVENT_SQ_DOORBELL  1u
#define SX_EVENT_CQ_DOORBELL  2u
#define SX_EVENT_SQE_FETCH    3u
#define SX_EVENT_CQE_WRITE    4u
#define SX_EVENT_MSIX_WRITE   5u
#define SX_EVENT_FTL_PROTOCOL 6u
#define SX_EVENT_BAR_ACCESS   7u
#define SX_EVENT_HMB          8u
#define SX_EVENT_CPL_HELD     9u
#define SX_EVENT_BUS_MASTER   10u

/* Event 10 information */
#define SX_EVENT_BUS_MASTER_WRITE  (1u << 0)

/* Event 8 information */
#define SX_EVENT_HMB_DISABLED     1u
#define SX_EVENT_HMB_INDEX        2u
#define SX_EVENT_HMB_BOUNDS       3u
#define SX_EVENT_HMB_HOST_ERROR   4u

/* Event 9 information: the slot, and bit 15 for a second completion dropped */
#define SX_EVENT_CPL_HELD_SLOT(i)  ((i) & 0xFFu)
#define SX_EVENT_CPL_HELD_DROPPED  (1u << 15)

/* CFG_COAL */
#define SX_FW_COAL_ENABLE         (1u << 0)
#define SX_FW_COAL_THRESHOLD_SHIFT 8
#define SX_FW_COAL_TIME_SHIFT     16

/* CFG_SGL */
#define SX_FW_SGL_ZERO_SC_SHIFT   0
#define SX_FW_SGL_BUCKET_SC_SHIFT 8
#define SX_FW_SGL_RESET           0x00001100u

/* CFG_IV_CD: vector v is bit v % 32 of word v / 32 */
#define SX_FW_IV_CD_WORD(v)       ((v) / 32u)
#define SX_FW_IV_CD_BIT(v)        (1u << ((v) % 32u))

/* HMB_CTRL, client build only */
#define SX_FW_HMB_ENABLE          (1u << 0)
#define SX_FW_HMB_BUSY            (1u << 1)

/* MBX_HEAD, MBX_ANSWER and MBX_PARK */
#define SX_FW_MBX_HEAD_VALID  (1u << 31)
#define SX_FW_MBX_FN(r)       (((r) >> 24) & 0x7u)
#define SX_FW_MBX_SLOT(r)     (((r) >> 16) & 0xFFu)
#define SX_FW_MBX_COUNT(r)    ((r) & 0x3u)
#define SX_FW_MBX_ANSWER_VALUE(slot, status) ((((slot) & 0xFFu) << 16) | ((status) & 0x7FFFu))
#define SX_FW_MBX_PARK_VALUE(slot) (((slot) & 0xFFu) << 16)

/* Completion status as CQE bits 31:17 */
#define SX_STATUS(sct, sc, dnr) ((((dnr) & 1u) << 14) | (((sct) & 7u) << 8) | ((sc) & 0xFFu))

/* Function registers, client build, f = 0 to 7 */
#define SX_FW_FN_BASE(f)      (0x400u + 0x20u * (f))
#define SX_FW_FN_STATUS(f)    (SX_FW_FN_BASE(f) + 0x00u)
#define SX_FW_FN_CTRL(f)      (SX_FW_FN_BASE(f) + 0x04u)
#define SX_FW_FN_QUEUES(f)    (SX_FW_FN_BASE(f) + 0x08u)
#define SX_FW_FN_VECTORS(f)   (SX_FW_FN_BASE(f) + 0x0Cu)
#define SX_FW_FN_ARB(f)       (SX_FW_FN_BASE(f) + 0x10u)
#define SX_FW_FN_COAL(f)      (SX_FW_FN_BASE(f) + 0x14u)
#define SX_FW_FN_NS(f)        (SX_FW_FN_BASE(f) + 0x18u)
#define SX_FW_FN_CC(f)        (SX_FW_FN_BASE(f) + 0x1Cu)

/* FN_STATUS */
#define SX_FN_STATUS_RDY      (1u << 0)
#define SX_FN_STATUS_CFS      (1u << 1)
#define SX_FN_STATUS_SHST_SHIFT 2
#define SX_FN_STATUS_SHST_MASK  (3u << SX_FN_STATUS_SHST_SHIFT)
#define SX_FN_STATUS_ENABLE   (1u << 4)
#define SX_FN_STATUS_SHUTDOWN (1u << 5)
#define SX_FN_STATUS_RESET    (1u << 6)
#define SX_FN_STATUS_REFUSED  (1u << 7)
#define SX_FN_STATUS_CC_EN    (1u << 8)

/* FN_CTRL takes the FW_CTRL bit masks; bit 1 is the reset release */

/* FN_QUEUES and FN_VECTORS */
#define SX_FN_RANGE(first, count) ((((count) & 0x7Fu) << 16) | ((first) & 0x7Fu))
#define SX_FN_RANGE_FIRST(r)  ((r) & 0x7Fu)
#define SX_FN_RANGE_COUNT(r)  (((r) >> 16) & 0x7Fu)

/* NS_FORMAT */
#define SX_FW_NS_ACTIVE       (1u << 0)
#define SX_FW_NS_LBADS_SHIFT  4

#endif
