#ifndef ERO_REGS_H
#define ERO_REGS_H

/* ADDRESSES */
#define ERO_REG_ID           0x000u
#define ERO_REG_PARAMS       0x004u
#define ERO_REG_STATUS       0x008u
#define ERO_REG_WR_CAP       0x010u
#define ERO_REG_BURST_MIN    0x014u
#define ERO_REG_QUANTUM      0x018u
#define ERO_REG_POOL_CAP     0x01Cu
#define ERO_REG_HOLD_CAP     0x020u
#define ERO_REG_MODE_CONN    0x100u
#define ERO_REG_MODE_CTRL    0x104u
#define ERO_REG_MODE_MAXH2C  0x108u
#define ERO_REG_MODE_ICD     0x10Cu
#define ERO_REG_MODE_MSS     0x110u
#define ERO_REG_MODE_G       0x114u
#define ERO_REG_MODE_K       0x118u
#define ERO_REG_MODE_CMD     0x11Cu
#define ERO_REG_GUAR_FREE    0x120u
#define ERO_REG_FENCE        0x124u
#define ERO_REG_CONN_STATUS  0x128u
#define ERO_REG_DIGEST_ERRS  0x12Cu
#define ERO_REG_FAULT_STATUS 0x140u
#define ERO_REG_FAULT_HEAD   0x144u
#define ERO_REG_FAULT_POP    0x148u
#define ERO_REG_ERR_STATUS   0x180u
#define ERO_REG_ERR_HEAD     0x184u
#define ERO_REG_ERR_TAG      0x188u
#define ERO_REG_ERR_POP      0x18Cu
#define ERO_REG_ERR_OVERFLOW 0x190u
#define ERO_REG_IRQ_STATUS   0x1C0u
#define ERO_REG_IRQ_ENABLE   0x1C4u
#define ERO_REG_EXQ_STATUS   0x200u
#define ERO_REG_EXQ_POP      0x204u
#define ERO_REG_EXQ_DATA     0x400u

#define ERO_EXQ_DATA_WORDS   64u
#define ERO_REG_EXQ_DATA_WORD(n) (ERO_REG_EXQ_DATA + 4u * (n))

/* IDENTIFICATION */
#define ERO_ID_VALUE 0x45524F31u

#define ERO_PARAMS_CONNS_SHIFT       0u
#define ERO_PARAMS_CONNS_MASK        0x0000FFFFu
#define ERO_PARAMS_CONTEXTS16_SHIFT  16u
#define ERO_PARAMS_CONTEXTS16_MASK   0xFFFF0000u

#define ERO_STATUS_INIT_DONE         0x00000001u

/* GLOBAL SETTINGS */
#define ERO_WR_CAP_MASK      0x0000003Fu
#define ERO_WR_CAP_RESET     4u
#define ERO_WR_CAP_MIN       1u
#define ERO_WR_CAP_MAX       32u
#define ERO_BURST_MIN_MASK   0x00001FFFu
#define ERO_BURST_MIN_RESET  512u
#define ERO_QUANTUM_MASK     0x0000FFFFu
#define ERO_QUANTUM_RESET    512u
#define ERO_POOL_CAP_MASK    0x000003FFu
#define ERO_POOL_CAP_RESET   64u
#define ERO_HOLD_CAP_MASK    0x0000007Fu
#define ERO_HOLD_CAP_RESET   8u

/* MODE TABLE */
#define ERO_MODE_CONN_SHIFT         0u
#define ERO_MODE_CONN_MASK          0x000003FFu

#define ERO_MODE_CTRL_ENABLE        0x00000001u
#define ERO_MODE_CTRL_ROLE_TARGET   0x00000002u
#define ERO_MODE_CTRL_HDGST         0x00000004u
#define ERO_MODE_CTRL_DDGST         0x00000008u
#define ERO_MODE_CTRL_RX_PDA_SHIFT  8u
#define ERO_MODE_CTRL_RX_PDA_MASK   0x00001F00u
#define ERO_MODE_CTRL_TX_PDA_SHIFT  16u
#define ERO_MODE_CTRL_TX_PDA_MASK   0x001F0000u
#define ERO_MODE_CTRL_WEIGHT_SHIFT  24u
#define ERO_MODE_CTRL_WEIGHT_MASK   0x0F000000u

#define ERO_MODE_MAXH2C_MASK        0x00FFFFFFu
#define ERO_MODE_MAXH2C_MIN         4096u
#define ERO_MODE_ICD_MASK           0x0000FFFFu
#define ERO_MODE_MSS_MASK           0x0000FFFFu
#define ERO_MODE_MSS_MIN            128u
#define ERO_MODE_G_MASK             0x000FFFFFu
#define ERO_MODE_G_MIN              128u
#define ERO_MODE_K_MASK             0x000FFFFFu
#define ERO_MODE_SHARE_UNIT         64u

/* Supported alignment codes: data starts at a multiple of (code + 1) * 4 bytes. */
#define ERO_PDA_4                   0u
#define ERO_PDA_8                   1u
#define ERO_PDA_16                  3u
#define ERO_PDA_32                  7u
#define ERO_PDA_64                  15u
#define ERO_PDA_128                 31u

#define ERO_MODE_CMD_COMMIT         1u
#define ERO_MODE_CMD_LOAD           2u
#define ERO_MODE_CMD_BUSY           0x00000001u
#define ERO_MODE_CMD_REFUSED        0x00000002u
#define ERO_MODE_CMD_REASON_SHIFT   4u
#define ERO_MODE_CMD_REASON_MASK    0x000000F0u

/* REFUSAL REASONS */
#define ERO_REASON_NONE             0u
#define ERO_REASON_LOCKED           1u /* ROLE, G or K changed while enabled */
#define ERO_REASON_SHARE            2u /* G below 128, or G or K not a multiple of 64 */
#define ERO_REASON_GUAR_FREE        3u /* enable with GUAR_FREE below G */
#define ERO_REASON_ALIGN            4u /* alignment code not supported */
#define ERO_REASON_SCHED            5u /* WEIGHT zero, or MSS below 128 */
#define ERO_REASON_DISABLE          6u /* disable before FENCED and CLOSED, or while REPORTED */
#define ERO_REASON_MAXH2C           7u /* MODE_MAXH2C below 4,096 or not a multiple of 4 */
#define ERO_REASON_FENCED           8u /* ENABLE kept on an enabled connection with a fence */
#define ERO_REASON_GRANT_WAIT       9u /* disable while a grant of the connection waits on rxcr */

/* SHARED BUFFER */
#define ERO_GUAR_FREE_MASK          0x000FFFFFu

/* FENCING AND CONNECTION STATE */
#define ERO_FENCE_CONN_SHIFT        0u
#define ERO_FENCE_CONN_MASK         0x000003FFu

#define ERO_CONN_STATUS_ENABLED     0x00000001u
#define ERO_CONN_STATUS_FENCING     0x00000002u
#define ERO_CONN_STATUS_FENCED      0x00000004u
#define ERO_CONN_STATUS_CLOSED      0x00000008u
#define ERO_CONN_STATUS_REPORTED    0x00000010u

#define ERO_DIGEST_ERRS_HDGST_SHIFT 0u
#define ERO_DIGEST_ERRS_HDGST_MASK  0x0000FFFFu
#define ERO_DIGEST_ERRS_DDGST_SHIFT 16u
#define ERO_DIGEST_ERRS_DDGST_MASK  0xFFFF0000u
#define ERO_DIGEST_ERRS_MAX         65535u

#define ERO_FAULT_STATUS_COUNT_SHIFT 0u
#define ERO_FAULT_STATUS_COUNT_MASK  0x000007FFu
#define ERO_FAULT_HEAD_CONN_SHIFT    0u
#define ERO_FAULT_HEAD_CONN_MASK     0x000003FFu
#define ERO_FAULT_HEAD_CODE_SHIFT    16u
#define ERO_FAULT_HEAD_CODE_MASK     0x001F0000u
#define ERO_FAULT_HEAD_VALID         0x80000000u

/* ERROR LOG */
#define ERO_ERR_LOG_ENTRIES          64u
#define ERO_ERR_STATUS_COUNT_SHIFT   0u
#define ERO_ERR_STATUS_COUNT_MASK    0x000000FFu
#define ERO_ERR_HEAD_CONN_SHIFT      0u
#define ERO_ERR_HEAD_CONN_MASK       0x000003FFu
#define ERO_ERR_HEAD_CODE_SHIFT      16u
#define ERO_ERR_HEAD_CODE_MASK       0x001F0000u
#define ERO_ERR_HEAD_FATAL           0x01000000u
#define ERO_ERR_HEAD_VALID           0x80000000u
#define ERO_ERR_TAG_SHIFT            0u
#define ERO_ERR_TAG_MASK             0x0000FFFFu
#define ERO_ERR_OVERFLOW_SHIFT       0u
#define ERO_ERR_OVERFLOW_MASK        0x0000FFFFu

/* Event codes of ERR_HEAD and FAULT_HEAD */
#define ERO_ERR_NONE                 0u
#define ERO_ERR_HDR_TYPE             1u
#define ERO_ERR_HDR_HLEN             2u
#define ERO_ERR_HDR_PDO              3u
#define ERO_ERR_HDR_PLEN             4u
#define ERO_ERR_HDR_FLAGS            5u
#define ERO_ERR_HDR_DATAL            6u
#define ERO_ERR_HDR_ICD              7u
#define ERO_ERR_HDGST                8u
#define ERO_ERR_DDGST                9u
#define ERO_ERR_DATA_RANGE           10u
#define ERO_ERR_TAG_FOREIGN          11u
#define ERO_ERR_TAG_INVALID          12u
#define ERO_ERR_AXI_WRITE            13u
#define ERO_ERR_AXI_READ             14u
#define ERO_ERR_FENCE_CMD            15u
#define ERO_ERR_FRAMING              16u

/* INTERRUPT */
#define ERO_IRQ_EXQ                  0x00000001u
#define ERO_IRQ_FAULT                0x00000002u
#define ERO_IRQ_ERR                  0x00000004u
#define ERO_IRQ_ENABLE_RESET         0u

/* EXCEPTION QUEUE */
#define ERO_EXQ_RECORDS              16u
#define ERO_EXQ_RECORD_MAX           256u
#define ERO_EXQ_RAW_TYPE             5u
#define ERO_EXQ_STATUS_CONN_SHIFT    0u
#define ERO_EXQ_STATUS_CONN_MASK     0x000003FFu
#define ERO_EXQ_STATUS_LEN_SHIFT     16u
#define ERO_EXQ_STATUS_LEN_MASK      0x01FF0000u
#define ERO_EXQ_STATUS_RECORDS_SHIFT 26u
#define ERO_EXQ_STATUS_RECORDS_MASK  0x7C000000u
#define ERO_EXQ_STATUS_VALID         0x80000000u

#endif
