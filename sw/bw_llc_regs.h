/* Basswood LLC registers */

#ifndef BW_LLC_REGS_H
#define BW_LLC_REGS_H

/* Identification */
#define BW_LLC_ID                           0x0000u
#define BW_LLC_ID_VALUE                     0x42574C43u

#define BW_LLC_BUILD                        0x0004u
#define BW_LLC_BUILD_SLICES_SHIFT           0u
#define BW_LLC_BUILD_SLICES_MASK            0x0000000Fu
#define BW_LLC_BUILD_WAYS_SHIFT             4u
#define BW_LLC_BUILD_WAYS_MASK              0x000001F0u
#define BW_LLC_BUILD_SETS_LOG2_SHIFT        9u
#define BW_LLC_BUILD_SETS_LOG2_MASK         0x00003E00u
#define BW_LLC_BUILD_MSHRS_SHIFT            14u
#define BW_LLC_BUILD_MSHRS_MASK             0x001FC000u
#define BW_LLC_BUILD_PARTS_SHIFT            21u
#define BW_LLC_BUILD_PARTS_MASK             0x03E00000u
#define BW_LLC_BUILD_HIST_LOG2_SHIFT        26u
#define BW_LLC_BUILD_HIST_LOG2_MASK         0x7C000000u

#define BW_LLC_INIT_STATUS                  0x0008u
#define BW_LLC_INIT_STATUS_DONE             0x00000001u
#define BW_LLC_INIT_STATUS_WAYS_ON          0x00000002u
#define BW_LLC_INIT_STATUS_SLICE_DONE_SHIFT 8u
#define BW_LLC_INIT_STATUS_SLICE_DONE_MASK  0x0000FF00u
#define BW_LLC_INIT_STATUS_RESET            0x00000000u

/* Cost learning */
#define BW_LLC_QDEPTH_WEIGHT                0x000Cu
#define BW_LLC_QDEPTH_WEIGHT_MASK           0x000000FFu
#define BW_LLC_QDEPTH_WEIGHT_RESET          0x00000000u

#define BW_LLC_POLICY_MODE                  0x0010u
#define BW_LLC_POLICY_MODE_MASK             0x00000003u
#define BW_LLC_POLICY_MODE_AUTO             0u
#define BW_LLC_POLICY_MODE_FORCE_ON         1u
#define BW_LLC_POLICY_MODE_FORCE_OFF        2u
#define BW_LLC_POLICY_MODE_RESET            0x00000000u

#define BW_LLC_THRESH_INIT                  0x0014u
#define BW_LLC_THRESH_INIT_MASK             0x0000FFFFu
#define BW_LLC_THRESH_INIT_RESET            0x00000080u

#define BW_LLC_THRESH_LIMITS                0x0018u
#define BW_LLC_THRESH_LIMITS_LOWER_SHIFT    0u
#define BW_LLC_THRESH_LIMITS_LOWER_MASK     0x0000FFFFu
#define BW_LLC_THRESH_LIMITS_UPPER_SHIFT    16u
#define BW_LLC_THRESH_LIMITS_UPPER_MASK     0xFFFF0000u
#define BW_LLC_THRESH_LIMITS_RESET          0x04000010u

#define BW_LLC_BAND                         0x001Cu
#define BW_LLC_BAND_LOW_SHIFT               0u
#define BW_LLC_BAND_LOW_MASK                0x0000FFFFu
#define BW_LLC_BAND_HIGH_SHIFT              16u
#define BW_LLC_BAND_HIGH_MASK               0xFFFF0000u
#define BW_LLC_BAND_RESET                   0x04000200u

#define BW_LLC_PERIOD                       0x0020u
#define BW_LLC_PERIOD_LOG2_MASK             0x0000001Fu
#define BW_LLC_PERIOD_LOG2_MIN              4u
#define BW_LLC_PERIOD_LOG2_MAX              16u
#define BW_LLC_PERIOD_RESET                 0x0000000Eu

#define BW_LLC_TOLERANCE                    0x0024u
#define BW_LLC_TOLERANCE_MASK               0x0000FFFFu
#define BW_LLC_TOLERANCE_RESET              0x00000001u

#define BW_LLC_IO_COST                      0x0028u
#define BW_LLC_IO_COST_HIGH                 0x00000001u
#define BW_LLC_IO_COST_RESET                0x00000000u

#define BW_LLC_STASH_ENABLE                 0x002Cu
#define BW_LLC_STASH_ENABLE_ON              0x00000001u
#define BW_LLC_STASH_ENABLE_RESET           0x00000001u

/* Interrupts */
#define BW_LLC_IRQ_STATUS                   0x0030u
#define BW_LLC_IRQ_ENABLE                   0x0034u
#define BW_LLC_IRQ_WB_ERR                   0x00000001u
#define BW_LLC_IRQ_ECC_UNCORR               0x00000002u
#define BW_LLC_IRQ_MAINT_DONE               0x00000004u
#define BW_LLC_IRQ_TAG_UNCORR               0x00000008u
#define BW_LLC_IRQ_STRAY                    0x00000010u
#define BW_LLC_IRQ_WAY_DONE                 0x00000020u
#define BW_LLC_IRQ_WAY_FAULT                0x00000040u
#define BW_LLC_IRQ_STATUS_RESET             0x00000000u
#define BW_LLC_IRQ_ENABLE_RESET             0x00000000u

/* Threshold controllers */
#define BW_LLC_THRESH_SCOPE                 0x0038u
#define BW_LLC_THRESH_SCOPE_PARTITION       0x00000001u
#define BW_LLC_THRESH_SCOPE_RESET           0x00000000u

#define BW_LLC_THRESH_SELECT                0x003Cu
#define BW_LLC_THRESH_SELECT_MASK           0x0000000Fu
#define BW_LLC_THRESH_SELECT_RESET          0x00000000u

/* Partitions */
#define BW_LLC_WAY_MASK_BASE                0x0040u
#define BW_LLC_WAY_MASK_COUNT               16u
#define BW_LLC_WAY_MASK(p)                  (BW_LLC_WAY_MASK_BASE + 4u * (p))
#define BW_LLC_WAY_MASK_MASK                0x0000FFFFu

#define BW_LLC_PART_MAP_BASE                0x0080u
#define BW_LLC_PART_MAP_COUNT               8u
#define BW_LLC_PART_MAP(r)                  (BW_LLC_PART_MAP_BASE + 4u * (r))
#define BW_LLC_PART_MAP_FIELDS              8u
#define BW_LLC_PART_MAP_FIELD_MASK          0x0000000Fu
#define BW_LLC_PART_MAP_SHIFT(f)            (4u * (f))
#define BW_LLC_PART_MAP_RESET               0x00000000u

/* Slice readback */
#define BW_LLC_SLICE_STATUS_BASE            0x00C0u
#define BW_LLC_SLICE_STATUS_COUNT           8u
#define BW_LLC_SLICE_STATUS(s)              (BW_LLC_SLICE_STATUS_BASE + 4u * (s))
#define BW_LLC_SLICE_STATUS_THRESH_MASK     0x0000FFFFu
#define BW_LLC_SLICE_STATUS_CS_ON           0x00010000u
#define BW_LLC_SLICE_STATUS_INIT_DONE       0x00020000u
#define BW_LLC_SLICE_STATUS_IN_FLIGHT_SHIFT 18u
#define BW_LLC_SLICE_STATUS_IN_FLIGHT_MASK  0x01FC0000u
#define BW_LLC_SLICE_STATUS_RESET           0x00000000u

/* Maintenance */
#define BW_LLC_MAINT_CMD                    0x0100u
#define BW_LLC_MAINT_CMD_OP_SHIFT           0u
#define BW_LLC_MAINT_CMD_OP_MASK            0x00000003u
#define BW_LLC_MAINT_CMD_SCOPE_SHIFT        4u
#define BW_LLC_MAINT_CMD_SCOPE_MASK         0x00000030u
#define BW_LLC_MAINT_CMD_PART_SHIFT         8u
#define BW_LLC_MAINT_CMD_PART_MASK          0x00000F00u
#define BW_LLC_MAINT_CMD_RESET              0x00000000u
#define BW_LLC_MAINT_OP_CLEAN               1u
#define BW_LLC_MAINT_OP_INV                 2u
#define BW_LLC_MAINT_OP_CLEAN_INV           3u
#define BW_LLC_MAINT_SCOPE_RANGE            0u
#define BW_LLC_MAINT_SCOPE_PART             1u
#define BW_LLC_MAINT_SCOPE_ALL              2u

#define BW_LLC_MAINT_ADDR_LO                0x0104u
#define BW_LLC_MAINT_ADDR_HI                0x0108u
#define BW_LLC_MAINT_END_LO                 0x010Cu
#define BW_LLC_MAINT_END_HI                 0x0110u
#define BW_LLC_MAINT_LO_MASK                0xFFFFFFC0u
#define BW_LLC_MAINT_HI_MASK                0x0000FFFFu
#define BW_LLC_MAINT_ADDR_RESET             0x00000000u
#define BW_LLC_MAINT_ADDR_LO_RESET          0x00000000u
#define BW_LLC_MAINT_ADDR_HI_RESET          0x00000000u
#define BW_LLC_MAINT_END_LO_RESET           0x00000000u
#define BW_LLC_MAINT_END_HI_RESET           0x00000000u

#define BW_LLC_MAINT_STATUS                 0x0114u
#define BW_LLC_MAINT_STATUS_BUSY            0x00000001u
#define BW_LLC_MAINT_STATUS_DONE            0x00000002u
#define BW_LLC_MAINT_STATUS_RESET           0x00000000u

/* Error log */
#define BW_LLC_ERR_CORR_COUNT               0x0140u
#define BW_LLC_ERR_UNCORR_COUNT             0x0144u
#define BW_LLC_ERR_CORR_COUNT_RESET         0x00000000u
#define BW_LLC_ERR_UNCORR_COUNT_RESET       0x00000000u

#define BW_LLC_ERR_FIRST_LOC                0x0148u
#define BW_LLC_ERR_FIRST_LOC_SET_SHIFT      0u
#define BW_LLC_ERR_FIRST_LOC_SET_MASK       0x0000FFFFu
#define BW_LLC_ERR_FIRST_LOC_WAY_SHIFT      16u
#define BW_LLC_ERR_FIRST_LOC_WAY_MASK       0x000F0000u
#define BW_LLC_ERR_FIRST_LOC_WORD_SHIFT     20u
#define BW_LLC_ERR_FIRST_LOC_WORD_MASK      0x00700000u
#define BW_LLC_ERR_FIRST_LOC_SLICE_SHIFT    24u
#define BW_LLC_ERR_FIRST_LOC_SLICE_MASK     0x07000000u
#define BW_LLC_ERR_FIRST_LOC_RESET          0x00000000u

#define BW_LLC_ERR_FIRST_SYND               0x014Cu
#define BW_LLC_ERR_FIRST_SYND_MASK          0x000000FFu
#define BW_LLC_ERR_FIRST_SYND_RESET         0x00000000u

#define BW_LLC_ERR_STATUS                   0x0150u
#define BW_LLC_ERR_STATUS_UNCORR_VALID      0x00000001u
#define BW_LLC_ERR_STATUS_UNCORR_OVERFLOW   0x00000002u
#define BW_LLC_ERR_STATUS_WB_VALID          0x00000100u
#define BW_LLC_ERR_STATUS_WB_OVERFLOW       0x00000200u
#define BW_LLC_ERR_STATUS_WB_POISON         0x00000400u
#define BW_LLC_ERR_STATUS_WB_RESP_ERR       0x00000800u
#define BW_LLC_ERR_STATUS_RESET             0x00000000u

#define BW_LLC_WB_ERR_ADDR_LO               0x0154u
#define BW_LLC_WB_ERR_ADDR_HI               0x0158u
#define BW_LLC_WB_ERR_ADDR_LO_MASK          0xFFFFFFC0u
#define BW_LLC_WB_ERR_ADDR_HI_MASK          0x0000FFFFu
#define BW_LLC_WB_ERR_ADDR_LO_RESET         0x00000000u
#define BW_LLC_WB_ERR_ADDR_HI_RESET         0x00000000u

/* Tag error log */
#define BW_LLC_TAG_CORR_COUNT               0x0160u
#define BW_LLC_TAG_UNCORR_COUNT             0x0164u
#define BW_LLC_TAG_CORR_COUNT_RESET         0x00000000u
#define BW_LLC_TAG_UNCORR_COUNT_RESET       0x00000000u

#define BW_LLC_TAG_FIRST_LOC                0x0168u
#define BW_LLC_TAG_FIRST_LOC_SET_SHIFT      0u
#define BW_LLC_TAG_FIRST_LOC_SET_MASK       0x0000FFFFu
#define BW_LLC_TAG_FIRST_LOC_WAY_SHIFT      16u
#define BW_LLC_TAG_FIRST_LOC_WAY_MASK       0x000F0000u
#define BW_LLC_TAG_FIRST_LOC_SLICE_SHIFT    24u
#define BW_LLC_TAG_FIRST_LOC_SLICE_MASK     0x07000000u
#define BW_LLC_TAG_FIRST_LOC_DIRTY          0x10000000u
#define BW_LLC_TAG_FIRST_LOC_RESET          0x00000000u

#define BW_LLC_TAG_FIRST_SYND               0x016Cu
#define BW_LLC_TAG_FIRST_SYND_MASK          0x000000FFu
#define BW_LLC_TAG_FIRST_SYND_RESET         0x00000000u

#define BW_LLC_TAG_ERR_STATUS               0x0170u
#define BW_LLC_TAG_ERR_STATUS_VALID         0x00000001u
#define BW_LLC_TAG_ERR_STATUS_OVERFLOW      0x00000002u
#define BW_LLC_TAG_ERR_STATUS_RESET         0x00000000u

/* Unexpected memory responses */
#define BW_LLC_STRAY_COUNT                  0x0174u
#define BW_LLC_STRAY_COUNT_RESET            0x00000000u

#define BW_LLC_STRAY_FIRST                  0x0178u
#define BW_LLC_STRAY_FIRST_ID_SHIFT         0u
#define BW_LLC_STRAY_FIRST_ID_MASK          0x0000003Fu
#define BW_LLC_STRAY_FIRST_B                0x00000100u
#define BW_LLC_STRAY_FIRST_SLICE_SHIFT      12u
#define BW_LLC_STRAY_FIRST_SLICE_MASK       0x00007000u
#define BW_LLC_STRAY_FIRST_RESET            0x00000000u

#define BW_LLC_STRAY_STATUS                 0x017Cu
#define BW_LLC_STRAY_STATUS_VALID           0x00000001u
#define BW_LLC_STRAY_STATUS_OVERFLOW        0x00000002u
#define BW_LLC_STRAY_STATUS_RESET           0x00000000u

/* Way power */
#define BW_LLC_WAY_ENABLE                   0x0180u
#define BW_LLC_WAY_ENABLE_MASK              0x0000FFFFu

#define BW_LLC_WAY_STATUS                   0x0184u
#define BW_LLC_WAY_STATUS_BUSY              0x00000001u
#define BW_LLC_WAY_STATUS_DONE              0x00000002u
#define BW_LLC_WAY_STATUS_RESET             0x00000000u

#define BW_LLC_WAY_STATE                    0x0188u
#define BW_LLC_WAY_STATE_SHIFT(w)           (2u * (w))
#define BW_LLC_WAY_STATE_FIELD_MASK         0x00000003u
#define BW_LLC_WAY_STATE_OFF                0u
#define BW_LLC_WAY_STATE_WAKING             1u
#define BW_LLC_WAY_STATE_DRAINING           2u
#define BW_LLC_WAY_STATE_ON                 3u

#define BW_LLC_WAY_POWER                    0x018Cu
#define BW_LLC_WAY_POWER_REQ_SHIFT          0u
#define BW_LLC_WAY_POWER_REQ_MASK           0x0000FFFFu
#define BW_LLC_WAY_POWER_GOOD_SHIFT         16u
#define BW_LLC_WAY_POWER_GOOD_MASK          0xFFFF0000u

#define BW_LLC_WAY_WAKE                     0x0190u
#define BW_LLC_WAY_WAKE_MASK                0x0000FFFFu
#define BW_LLC_WAY_WAKE_RESET               0x00000040u

#define BW_LLC_WAY_FAULT                    0x0194u
#define BW_LLC_WAY_FAULT_MASK               0x0000FFFFu
#define BW_LLC_WAY_FAULT_RESET              0x00000000u

/* Per-partition counters; read LO before HI */
#define BW_LLC_PART_CNT_BASE                0x1000u
#define BW_LLC_PART_CNT_STRIDE              32u
#define BW_LLC_PART_CNT(p)                  (BW_LLC_PART_CNT_BASE + BW_LLC_PART_CNT_STRIDE * (p))
#define BW_LLC_PART_CNT_HIT_LO              0x00u
#define BW_LLC_PART_CNT_HIT_HI              0x04u
#define BW_LLC_PART_CNT_MISS_LO             0x08u
#define BW_LLC_PART_CNT_MISS_HI             0x0Cu
#define BW_LLC_PART_CNT_HCF_LO              0x10u
#define BW_LLC_PART_CNT_HCF_HI              0x14u
#define BW_LLC_PART_CNT_OCCUPANCY           0x18u
#define BW_LLC_PART_CNT_HI_MASK             0x0000FFFFu
#define BW_LLC_PART_CNT_RESET               0x00000000u

/* Per-partition stash allocation counters; read LO before HI */
#define BW_LLC_STASH_CNT_BASE               0x1200u
#define BW_LLC_STASH_CNT_STRIDE             8u
#define BW_LLC_STASH_CNT(p)                 (BW_LLC_STASH_CNT_BASE + BW_LLC_STASH_CNT_STRIDE * (p))
#define BW_LLC_STASH_CNT_LO                 0x00u
#define BW_LLC_STASH_CNT_HI                 0x04u
#define BW_LLC_STASH_CNT_HI_MASK            0x0000FFFFu
#define BW_LLC_STASH_CNT_RESET              0x00000000u

#endif /* BW_LLC_REGS_H */
