#ifndef ATL_REGS_H
#define ATL_REGS_H

/* REGISTER OFFSETS */
#define ATL_ID                    0x000u
#define ATL_CTRL                  0x004u
#define ATL_STATUS                0x008u
#define ATL_SLOT_START            0x00Cu
#define ATL_IRQ_STATUS            0x010u
#define ATL_IRQ_ENABLE            0x014u
#define ATL_STATUS_POP            0x018u

#define ATL_NS_TABLE_ADDR_LO      0x100u
#define ATL_NS_TABLE_ADDR_HI      0x104u
#define ATL_NS_TABLE_COUNT        0x108u
#define ATL_NS_RESULT_ADDR_LO     0x10Cu
#define ATL_NS_RESULT_ADDR_HI     0x110u
#define ATL_NS_SLOT_CFG           0x114u
#define ATL_NS_BUDGET             0x11Cu
#define ATL_NS_SS_LSIZE           0x120u
#define ATL_NS_ESC_THRESHOLD(a)   (0x124u + 4u * (unsigned)(a))  /* a = log2(AL), 0 to 4 */
#define ATL_NS_RNTI(k)            (0x140u + 4u * (unsigned)(k))
#define ATL_NS_CORESET_GEOM(c)    (0x180u + 8u * (unsigned)(c))
#define ATL_NS_CORESET_SHIFT(c)   (0x184u + 8u * (unsigned)(c))
#define ATL_NS_PBCH_JOB(p)        (0x1A0u + 4u * (unsigned)(p))
#define ATL_NS_PBCH_FLOOR         0x1A8u
#define ATL_NS_UCI_ADDR_LO        0x1ACu
#define ATL_NS_UCI_ADDR_HI        0x1B0u
#define ATL_NS_UCI_COUNT          0x1B4u

#define ATL_CNT_STREAM_ERR        0x200u
#define ATL_CNT_START_REFUSED     0x204u
#define ATL_CNT_HALF_REFUSED      0x208u
#define ATL_CNT_TABLE_OVERRUN     0x20Cu
#define ATL_CNT_DESC_ERR          0x210u
#define ATL_CNT_INVALID           0x214u
#define ATL_CNT_LLR_MISSING       0x218u
#define ATL_CNT_RESULT_ERR        0x21Cu
#define ATL_CNT_FIFO_OVERFLOW     0x220u
#define ATL_CNT_BUDGET            0x224u
#define ATL_CNT_ESCALATED         0x228u
#define ATL_CNT_DCI_FOUND         0x22Cu
#define ATL_CNT_SLOTS_DONE        0x230u
#define ATL_CNT_PBCH_FOUND        0x234u
#define ATL_CNT_UCI_FOUND         0x238u
#define ATL_CNT_MASK              0xFFFFu

/* LIMITS */
#define ATL_ID_VALUE              0x41544C01u
#define ATL_RNTI_NUM              8u
#define ATL_CORESET_NUM           4u
#define ATL_AL_NUM                5u
#define ATL_SS_NUM                16u
#define ATL_TABLE_MAX             64u
#define ATL_STATUS_FIFO_DEPTH     128u
#define ATL_PBCH_NUM              2u
#define ATL_PBCH_RECORD_BASE      64u  /* record row of PBCH job 0 */
#define ATL_UCI_MAX               16u  /* larger UCI counts are taken as 16 */
#define ATL_UCI_RECORD_BASE       66u  /* record row of UCI job 0 */

/* CTRL AND STATUS */
#define ATL_CTRL_POLICY_DENY      0x00000001u

#define ATL_STATUS_CTX_BUSY_SHIFT     0u
#define ATL_STATUS_CTX_BUSY_MASK      0x00000003u
#define ATL_STATUS_HALF_SEALED_SHIFT  2u
#define ATL_STATUS_HALF_SEALED_MASK   0x0000000Cu
#define ATL_STATUS_DEC_BUSY           0x00000010u
#define ATL_STATUS_FIFO_LEVEL_SHIFT   8u
#define ATL_STATUS_FIFO_LEVEL_MASK    0x0000FF00u
#define ATL_STATUS_SEQ_SHIFT          16u
#define ATL_STATUS_SEQ_MASK           0x00FF0000u

#define ATL_SLOT_START_GO         0x00000001u

/* NEXT-SLOT FIELDS */
#define ATL_NS_ADDR_HI_MASK           0x000000FFu
#define ATL_NS_TABLE_COUNT_MASK       0x000000FFu
#define ATL_NS_SLOT_CFG_HALF          0x00000001u
#define ATL_NS_SLOT_CFG_ET            0x00000002u
#define ATL_NS_SLOT_CFG_ESC           0x00000004u
#define ATL_NS_ESC_THRESHOLD_MASK     0x0000FFFFu  /* jobs starting at L = 2 */
#define ATL_NS_ESC_THRESHOLD_L4_SHIFT 16u
#define ATL_NS_ESC_THRESHOLD_L4_MASK  0xFFFF0000u  /* jobs starting at L = 4 */
#define ATL_NS_BUDGET_MASK            0x00FFFFFFu

#define ATL_NS_SS_LSIZE_SHIFT(s)      (2u * (unsigned)(s))
#define ATL_NS_SS_LSIZE_MASK(s)       (0x3u << ATL_NS_SS_LSIZE_SHIFT(s))
#define ATL_LSIZE_8_DEFAULT           0u
#define ATL_LSIZE_2                   1u
#define ATL_LSIZE_4                   2u
#define ATL_LSIZE_8                   3u

#define ATL_NS_RNTI_VALUE_SHIFT       0u
#define ATL_NS_RNTI_VALUE_MASK        0x0000FFFFu
#define ATL_NS_RNTI_EXPECTED_SHIFT    24u
#define ATL_NS_RNTI_EXPECTED_MASK     0x0F000000u

#define ATL_GEOM_STORE_BASE_SHIFT     0u
#define ATL_GEOM_STORE_BASE_MASK      0x0000007Fu
#define ATL_GEOM_CCE_COUNT_SHIFT      8u
#define ATL_GEOM_CCE_COUNT_MASK       0x0000FF00u
#define ATL_GEOM_DURATION_SHIFT       16u
#define ATL_GEOM_DURATION_MASK        0x00030000u
#define ATL_GEOM_BUNDLE_SHIFT         20u
#define ATL_GEOM_BUNDLE_MASK          0x00700000u
#define ATL_GEOM_INTERLEAVED          0x01000000u
#define ATL_GEOM_R_SHIFT              28u
#define ATL_GEOM_R_MASK               0x70000000u
#define ATL_CORESET_SHIFT_MASK        0x000001FFu

#define ATL_PBCH_ENABLE               0x00000001u
#define ATL_PBCH_LSIZE_SHIFT          1u
#define ATL_PBCH_LSIZE_MASK           0x00000006u  /* ATL_LSIZE_* codes */
#define ATL_PBCH_LMAX64               0x00000008u
#define ATL_PBCH_PHASE_SHIFT          4u
#define ATL_PBCH_PHASE_MASK           0x00000070u
#define ATL_PBCH_FIRST_CCE_SHIFT      8u
#define ATL_PBCH_FIRST_CCE_MASK       0x00007F00u
#define ATL_PBCH_CELL_ID_SHIFT        16u
#define ATL_PBCH_CELL_ID_MASK         0x03FF0000u
#define ATL_NS_PBCH_FLOOR_MASK        0x0000FFFFu
#define ATL_NS_UCI_COUNT_MASK         0x000000FFu

/* INTERRUPT CAUSES */
#define ATL_IRQ_SLOT_DONE         (1u << 0)
#define ATL_IRQ_DCI_FOUND         (1u << 1)
#define ATL_IRQ_STATUS_AVAIL      (1u << 2)
#define ATL_IRQ_STREAM_ERR        (1u << 3)
#define ATL_IRQ_TABLE_OVERRUN     (1u << 4)
#define ATL_IRQ_HALF_REFUSED      (1u << 5)
#define ATL_IRQ_DESC_ERR          (1u << 6)
#define ATL_IRQ_RESULT_ERR        (1u << 7)
#define ATL_IRQ_FIFO_OVERFLOW     (1u << 8)
#define ATL_IRQ_BUDGET            (1u << 9)
#define ATL_IRQ_PBCH_FOUND        (1u << 10)
#define ATL_IRQ_UCI_FOUND         (1u << 11)
#define ATL_IRQ_ALL               0x00000FFFu

/* ENTRY STATUS CODES */
#define ATL_ST_NOT_FOUND          0u
#define ATL_ST_FOUND              1u
#define ATL_ST_SKIPPED            2u
#define ATL_ST_BUDGET             3u
#define ATL_ST_INVALID            4u
#define ATL_ST_LLR_MISSING        5u
#define ATL_ST_DESC_ERROR         6u

/* STATUS WORD */
#define ATL_SW_ENTRY_SHIFT        0u
#define ATL_SW_ENTRY_MASK         0x0000003Fu
#define ATL_SW_STATUS_SHIFT       6u
#define ATL_SW_STATUS_MASK        0x000003C0u
#define ATL_SW_RNTI_IDX_SHIFT     10u
#define ATL_SW_RNTI_IDX_MASK      0x00001C00u
#define ATL_SW_PBCH               0x00002000u
#define ATL_SW_UCI                0x00004000u
#define ATL_SW_SEQ_SHIFT          16u
#define ATL_SW_SEQ_MASK           0x00FF0000u
#define ATL_SW_VALID              0x80000000u

/* DESCRIPTOR, BIT POSITIONS IN THE 16-BYTE ENTRY */
#define ATL_DESC_BYTES            16u
#define ATL_DESC_CORESET_LSB      0u
#define ATL_DESC_CORESET_BITS     2u
#define ATL_DESC_FIRST_CCE_LSB    8u
#define ATL_DESC_FIRST_CCE_BITS   7u
#define ATL_DESC_AL_LSB           16u
#define ATL_DESC_AL_BITS          3u
#define ATL_DESC_A_LSB            24u
#define ATL_DESC_A_BITS           8u
#define ATL_DESC_C_INIT_LSB       32u
#define ATL_DESC_C_INIT_BITS      31u
#define ATL_DESC_RNTI_MASK_LSB    64u
#define ATL_DESC_RNTI_MASK_BITS   8u
#define ATL_DESC_SS_LSB           72u
#define ATL_DESC_SS_BITS          4u

/* UCI DESCRIPTOR, BIT POSITIONS IN THE 16-BYTE ENTRY */
#define ATL_UCI_DESC_BYTES          16u
#define ATL_UCI_DESC_FIRST_CCE_LSB  0u
#define ATL_UCI_DESC_FIRST_CCE_BITS 7u
#define ATL_UCI_DESC_E_LSB          8u
#define ATL_UCI_DESC_E_BITS         14u
#define ATL_UCI_DESC_A_LSB          24u
#define ATL_UCI_DESC_A_BITS         8u
#define ATL_UCI_DESC_LSIZE_LSB      32u
#define ATL_UCI_DESC_LSIZE_BITS     2u  /* ATL_LSIZE_* codes */

/* RESULT RECORD, BIT POSITIONS IN THE 32-BYTE RECORD */
#define ATL_RECORD_BYTES          32u
#define ATL_REC_PAYLOAD_LSB       0u
#define ATL_REC_PAYLOAD_BITS      140u
#define ATL_REC_PBCH_LSB          140u
#define ATL_REC_PBCH_BITS         1u
#define ATL_REC_UCI_LSB           141u
#define ATL_REC_UCI_BITS          1u
#define ATL_REC_STATUS_LSB        144u
#define ATL_REC_STATUS_BITS       4u
#define ATL_REC_RNTI_IDX_LSB      148u
#define ATL_REC_RNTI_IDX_BITS     3u
#define ATL_REC_ESCALATED_LSB     151u
#define ATL_REC_ESCALATED_BITS    1u
#define ATL_REC_LSIZE_LSB         152u
#define ATL_REC_LSIZE_BITS        2u
#define ATL_REC_ENTRY_LSB         154u
#define ATL_REC_ENTRY_BITS        6u
#define ATL_REC_METRIC_LSB        160u
#define ATL_REC_METRIC_BITS       16u
#define ATL_REC_METRIC_NO_ESC     0xFFFFu  /* NOT_FOUND job that may not escalate */
#define ATL_REC_CYCLES_LSB        176u
#define ATL_REC_CYCLES_BITS       16u
#define ATL_REC_A_LSB             192u
#define ATL_REC_A_BITS            8u
#define ATL_REC_SEQ_LSB           208u
#define ATL_REC_SEQ_BITS          8u
#define ATL_REC_LLR_SUM_HI_LSB    216u  /* bits 17:16 of a UCI job's sum */
#define ATL_REC_LLR_SUM_HI_BITS   2u
#define ATL_REC_RNTI_LSB          224u
#define ATL_REC_RNTI_BITS         16u
#define ATL_REC_LLR_SUM_LSB       240u
#define ATL_REC_LLR_SUM_BITS      16u

#endif
