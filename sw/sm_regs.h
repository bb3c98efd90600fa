/* ============================================================================
 * sm_regs.h : Stewartia-MBIST register offsets and fields
 * ============================================================================
 */
#ifndef SM_REGS_H
#define SM_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Block size
 * ----------------------------------------------------------------------------
 */
#define SM_SLOTS                  16u
#define SM_ROMS                   3u
#define SM_ROM_MAX                4u
#define SM_ELEMS                  16u
#define SM_OPS                    8u
#define SM_FIFO_DEPTH             64u
#define SM_WINDOW_BYTES           0x1000u

/* ----------------------------------------------------------------------------
 * Register offsets (bytes)
 * ----------------------------------------------------------------------------
 */
#define SM_ID                     0x000u
#define SM_CTRL                   0x004u
#define SM_MODE                   0x008u
#define SM_PROG                   0x00Cu
#define SM_BGSEL                  0x010u
#define SM_LOOPS                  0x014u
#define SM_ADDR_LO                0x018u
#define SM_ADDR_HI                0x01Cu
#define SM_PAUSE                  0x020u
#define SM_STOP_N                 0x024u
#define SM_BUDGET                 0x028u
#define SM_WAIT_LIMIT             0x030u
#define SM_HOLD_LIMIT             0x034u
#define SM_QTIMEOUT               0x038u
#define SM_TESTMODE               0x03Cu
#define SM_STATUS                 0x040u
#define SM_SLOT_FAIL              0x044u
#define SM_SLOT_DONE              0x048u
#define SM_UNSCHED                0x04Cu
#define SM_QTIMED                 0x050u
#define SM_INT_EN                 0x054u
#define SM_INT_STATUS             0x058u
#define SM_SESS_CYC               0x05Cu
#define SM_RUN_CYC                0x060u
#define SM_WAIT_CYC               0x064u
#define SM_SESS_COUNT             0x068u
#define SM_FIFO_STAT              0x06Cu
#define SM_FIFO_DATA0             0x070u
#define SM_FIFO_DATA1             0x074u
#define SM_BD_ADDR                0x078u
#define SM_BD_CMD                 0x07Cu
#define SM_BD_DATA0               0x080u
#define SM_BD_DATA1               0x084u
#define SM_BD_DATA2               0x088u
#define SM_BD_FLAGS               0x08Cu
#define SM_FAIL_CNT(n)            (0x0C0u + 4u * (uint32_t)(n))
#define SM_GEOM(n)                (0x100u + 4u * (uint32_t)(n))
#define SM_SLOT_CFG(n)            (0x140u + 4u * (uint32_t)(n))
#define SM_UCODE(n)               (0x180u + 4u * (uint32_t)(n))
#define SM_ROM(n)                 (0x1C0u + 4u * (uint32_t)(n))
#define SM_REPAIR_CTRL            0x200u
#define SM_REPAIR_MODE            0x204u
#define SM_REPAIR_STATUS          0x208u
#define SM_LOAD_ERR               0x20Cu
#define SM_REPAIRABLE             0x210u
#define SM_UNREPAIRABLE           0x214u
#define SM_FUSE_USED              0x218u
#define SM_TE_CTRL                0x240u
#define SM_TE_SHARE               0x244u
#define SM_TE_SLOTS               0x248u
#define SM_TE_STATUS              0x24Cu
#define SM_TE_FAIL                0x250u
#define SM_TE_FAIL_ADDR           0x254u
#define SM_TE_QTIMED              0x258u
#define SM_ECC_CORR               0x280u
#define SM_ECC_UNCORR             0x284u
#define SM_ECC_PARTIAL            0x288u
#define SM_ECC_ENC_FAIL           0x28Cu
#define SM_ECC_GEOM(n)            (0x2C0u + 4u * (uint32_t)(n))
#define SM_REPAIR(m, k)           (0x300u + 32u * (uint32_t)(m) + 4u * (uint32_t)(k))

#define SM_ROM_DONE               0x500u
#define SM_ROM_FAIL               0x504u
#define SM_ROM_UNSCHED            0x508u
#define SM_ROM_QTIMED             0x50Cu
#define SM_ROM_TE_SLOTS           0x510u
#define SM_ROM_TE_FAIL            0x514u
#define SM_ROM_TE_QTIMED          0x518u
#define SM_ROM_STRIDE             4u
#define SM_ROM_GEOM(r)            (0x520u + SM_ROM_STRIDE * (uint32_t)(r))
#define SM_ROM_CFG(r)             (0x530u + SM_ROM_STRIDE * (uint32_t)(r))
#define SM_ROM_EXP(r)             (0x540u + SM_ROM_STRIDE * (uint32_t)(r))
#define SM_ROM_SIG(r)             (0x550u + SM_ROM_STRIDE * (uint32_t)(r))
#define SM_ROM_TE_SIG(r)          (0x560u + SM_ROM_STRIDE * (uint32_t)(r))

#define SM_ID_VALUE               0x534D0300u

/* ----------------------------------------------------------------------------
 * Field helpers
 * ----------------------------------------------------------------------------
 */
#define SM_FIELD_GET(reg, name)   (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)
#define SM_FIELD_SET(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* ----------------------------------------------------------------------------
 * CTRL, write-only
 * ----------------------------------------------------------------------------
 */
#define SM_CTRL_START             (1u << 0)
#define SM_CTRL_ABORT             (1u << 1)
#define SM_CTRL_RESUME            (1u << 2)
#define SM_CTRL_FIFO_CLR          (1u << 3)

/* ----------------------------------------------------------------------------
 * Configuration, locked while STATUS.BUSY is set
 * ----------------------------------------------------------------------------
 */
#define SM_MODE_PARALLEL          (1u << 0)
#define SM_MODE_ALGO_SHIFT        1u
#define SM_MODE_ALGO_MASK         0x00000006u
#define SM_MODE_LOG_EN            (1u << 3)
#define SM_MODE_PORT_SHIFT        4u
#define SM_MODE_PORT_MASK         0x00000030u
#define SM_MODE_ENC_PATH          (1u << 6)

#define SM_PORT_MODE_ELEMENT      0u
#define SM_PORT_MODE_A            1u
#define SM_PORT_MODE_B            2u
#define SM_PORT_MODE_A_THEN_B     3u

#define SM_ALGO_MATS              0u
#define SM_ALGO_MARCH_C           1u
#define SM_ALGO_UCODE             2u

#define SM_PROG_ELEM_COUNT_SHIFT  0u
#define SM_PROG_ELEM_COUNT_MASK   0x0000001Fu

#define SM_BG_SOLID               (1u << 0)
#define SM_BG_CHECKER             (1u << 1)
#define SM_BG_ROW_STRIPE          (1u << 2)
#define SM_BG_COL_STRIPE          (1u << 3)
#define SM_BG_WALKING             (1u << 4)
#define SM_BGSEL_MASK             0x0000001Fu

#define SM_LOOPS_MASK             0x0000FFFFu
#define SM_ADDR_MASK              0x00003FFFu
#define SM_PAUSE_MASK             0x00FFFFFFu
#define SM_STOP_N_MASK            0x0000FFFFu
#define SM_BUDGET_MASK            0x000000FFu
#define SM_WAIT_LIMIT_MASK        0x00FFFFFFu
#define SM_HOLD_LIMIT_MASK        0x00FFFFFFu
#define SM_QTIMEOUT_MASK          0x0000FFFFu

#define SM_TESTMODE_SLOT_SHIFT    0u
#define SM_TESTMODE_SLOT_MASK     0x0000000Fu
#define SM_TESTMODE_ROM           (1u << 4)
#define SM_TESTMODE_EN            (1u << 8)

#define SM_SLOT_CFG_WEIGHT_SHIFT  0u
#define SM_SLOT_CFG_WEIGHT_MASK   0x0000000Fu
#define SM_SLOT_CFG_GROUP_SHIFT   4u
#define SM_SLOT_CFG_GROUP_MASK    0x000000F0u
#define SM_SLOT_CFG_ENABLE        (1u << 8)

/* ----------------------------------------------------------------------------
 * STATUS
 * ----------------------------------------------------------------------------
 */
#define SM_STATUS_BUSY            (1u << 0)
#define SM_STATUS_DONE            (1u << 1)
#define SM_STATUS_PASS            (1u << 2)
#define SM_STATUS_STOPPED         (1u << 3)
#define SM_STATUS_ABORTED         (1u << 4)
#define SM_STATUS_WAIT_OVER       (1u << 5)
#define SM_STATUS_TOKENS          (1u << 6)
#define SM_STATUS_SESSION         (1u << 7)
#define SM_STATUS_TESTMODE_ACTIVE (1u << 8)

/* ----------------------------------------------------------------------------
 * Interrupts (INT_EN, INT_STATUS write-one-to-clear)
 * ----------------------------------------------------------------------------
 */
#define SM_INT_DONE               (1u << 0)
#define SM_INT_STOP               (1u << 1)
#define SM_INT_FIFO_FULL          (1u << 2)
#define SM_INT_QTIMEOUT           (1u << 3)
#define SM_INT_WAIT_OVER          (1u << 4)
#define SM_INT_REPAIR             (1u << 5)
#define SM_INT_TE_DONE            (1u << 6)
#define SM_INT_TE_FAIL            (1u << 7)
#define SM_INT_ECC                (1u << 8)
#define SM_INT_ALL                0x000001FFu

/* ----------------------------------------------------------------------------
 * Fail FIFO window
 * ----------------------------------------------------------------------------
 */
#define SM_FIFO_STAT_LEVEL_SHIFT  0u
#define SM_FIFO_STAT_LEVEL_MASK   0x0000007Fu
#define SM_FIFO_STAT_EMPTY        (1u << 8)
#define SM_FIFO_STAT_FULL         (1u << 9)
#define SM_FIFO_STAT_OVERFLOW     (1u << 10)

#define SM_REC0_ADDR_SHIFT        0u
#define SM_REC0_ADDR_MASK         0x00003FFFu
#define SM_REC0_BIT_SHIFT         14u
#define SM_REC0_BIT_MASK          0x001FC000u
#define SM_REC0_MULTI             (1u << 21)
#define SM_REC0_MEMORY_SHIFT      22u
#define SM_REC0_MEMORY_MASK       0x03C00000u
#define SM_REC0_ELEMENT_SHIFT     26u
#define SM_REC0_ELEMENT_MASK      0x3C000000u
#define SM_REC0_PORT              (1u << 30)
#define SM_REC0_VALID             (1u << 31)

#define SM_REC1_PHASE_SHIFT       0u
#define SM_REC1_PHASE_MASK        0x00000007u
#define SM_REC1_BG_KIND_SHIFT     3u
#define SM_REC1_BG_KIND_MASK      0x00000038u
#define SM_REC1_WALK_SHIFT        6u
#define SM_REC1_WALK_MASK         0x00001FC0u
#define SM_REC1_MIRROR            (1u << 13)

/* ----------------------------------------------------------------------------
 * Backdoor
 * ----------------------------------------------------------------------------
 */
#define SM_BD_ADDR_ADDR_SHIFT     0u
#define SM_BD_ADDR_ADDR_MASK      0x00003FFFu
#define SM_BD_ADDR_SLOT_SHIFT     16u
#define SM_BD_ADDR_SLOT_MASK      0x000F0000u
#define SM_BD_ADDR_ROM            (1u << 20)

#define SM_BD_CMD_GO              (1u << 0)
#define SM_BD_CMD_WRITE           (1u << 1)
#define SM_BD_CMD_DECODE          (1u << 2)
#define SM_BD_CMD_PORT_B          (1u << 3)
#define SM_BD_CMD_BE_SHIFT        4u
#define SM_BD_CMD_BE_MASK         0x00001FF0u

#define SM_BD_DATA2_MASK          0x000000FFu

#define SM_BD_FLAGS_CORRECTED     (1u << 0)
#define SM_BD_FLAGS_UNCORRECTABLE (1u << 1)
#define SM_BD_FLAGS_DECODED       (1u << 8)

/* ----------------------------------------------------------------------------
 * Counters and geometry
 * ----------------------------------------------------------------------------
 */
#define SM_FAIL_CNT_MASK          0x0000FFFFu
#define SM_SESS_COUNT_MASK        0x0000FFFFu

#define SM_GEOM_WORDS_SHIFT       0u
#define SM_GEOM_WORDS_MASK        0x00007FFFu
#define SM_GEOM_WIDTH_SHIFT       15u
#define SM_GEOM_WIDTH_MASK        0x003F8000u
#define SM_GEOM_TWO_PORT          (1u << 22)
#define SM_GEOM_RD_LAT_SHIFT      23u
#define SM_GEOM_RD_LAT_MASK       0x01800000u
#define SM_GEOM_FOLD_LOG2_SHIFT   25u
#define SM_GEOM_FOLD_LOG2_MASK    0x0E000000u
#define SM_GEOM_MIRROR            (1u << 28)
#define SM_GEOM_ECC               (1u << 29)

/* ----------------------------------------------------------------------------
 * ECC slots (ECC_CORR, ECC_UNCORR, ECC_PARTIAL and ECC_ENC_FAIL are
 * write-one-to-clear, one bit per memory)
 * ----------------------------------------------------------------------------
 */
#define SM_ECC_SLOT_MASK          0x0000FFFFu

#define SM_ECC_GEOM_K_SHIFT       0u
#define SM_ECC_GEOM_K_MASK        0x0000007Fu
#define SM_ECC_GEOM_C_SHIFT       8u
#define SM_ECC_GEOM_C_MASK        0x00000F00u
#define SM_ECC_GEOM_ECC           (1u << 16)

/* ----------------------------------------------------------------------------
 * March microcode element (UCODE, ROM)
 * ----------------------------------------------------------------------------
 */
#define SM_OP_WRITE               0u
#define SM_OP_READ                1u
#define SM_OP_READ_NC             2u
#define SM_OP_PAUSE               3u

#define SM_SWEEP_FAST_COL         0u
#define SM_SWEEP_FAST_ROW         1u
#define SM_SWEEP_COMPLEMENT       2u

#define SM_UC_OP_BITS             3u
#define SM_UC_OP_SHIFT(k)         (SM_UC_OP_BITS * (uint32_t)(k))
#define SM_UC_OP_MASK(k)          (0x7u << SM_UC_OP_SHIFT(k))
#define SM_UC_OPCNT_SHIFT         24u
#define SM_UC_OPCNT_MASK          0x07000000u
#define SM_UC_DOWN                (1u << 27)
#define SM_UC_SWEEP_SHIFT         28u
#define SM_UC_SWEEP_MASK          0x30000000u
#define SM_UC_PORT_B              (1u << 30)
#define SM_UC_RSVD_MASK           0x80000000u

/* One operation: kind and polarity (0 background, 1 complement). */
#define SM_UC_OP(kind, pol)       ((((uint32_t)(kind) & 0x3u) << 1) | ((uint32_t)(pol) & 0x1u))

/* Element header for count operations, direction and sweep. */
#define SM_UC_HEAD(count, down, sweep)                                    \
  (((((uint32_t)(count) - 1u) << SM_UC_OPCNT_SHIFT) & SM_UC_OPCNT_MASK) | \
   ((down) ? SM_UC_DOWN : 0u) |                                           \
   (((uint32_t)(sweep) << SM_UC_SWEEP_SHIFT) & SM_UC_SWEEP_MASK))

/* ----------------------------------------------------------------------------
 * Repair and fuse interface
 * ----------------------------------------------------------------------------
 */
#define SM_REPAIR_CTRL_MERGE      (1u << 0)
#define SM_REPAIR_CTRL_PROGRAM    (1u << 1)
#define SM_REPAIR_CTRL_CLEAR      (1u << 2)

#define SM_REPAIR_MODE_RAW        (1u << 0)
#define SM_REPAIR_MODE_BIRA_EN    (1u << 1)

#define SM_REPAIR_STATUS_LOADING     (1u << 0)
#define SM_REPAIR_STATUS_LOADED      (1u << 1)
#define SM_REPAIR_STATUS_BUSY        (1u << 2)
#define SM_REPAIR_STATUS_MERGED      (1u << 3)
#define SM_REPAIR_STATUS_PGM_DONE    (1u << 4)
#define SM_REPAIR_STATUS_PGM_FULL    (1u << 5)
#define SM_REPAIR_STATUS_PGM_TIMEOUT (1u << 6)
#define SM_REPAIR_STATUS_LOAD_ERR    (1u << 7)

#define SM_FUSE_USED_COUNT_SHIFT  0u
#define SM_FUSE_USED_COUNT_MASK   0x000000FFu
#define SM_FUSE_USED_FULL         (1u << 8)

/* REPAIR(m, k): k = 0..3 spare words, 4 spare column, 5 to 7 the analyzer's
 * new column and new words */
#define SM_REPAIR_SPARE_WORD(k)   (k)
#define SM_REPAIR_SPARE_COL       4u
#define SM_REPAIR_ALLOC_COL       5u
#define SM_REPAIR_ALLOC_WORD01    6u
#define SM_REPAIR_ALLOC_WORD23    7u

#define SM_REPAIR_ADDR_SHIFT      0u
#define SM_REPAIR_ADDR_MASK       0x00003FFFu
#define SM_REPAIR_BIT_SHIFT       0u
#define SM_REPAIR_BIT_MASK        0x0000007Fu
#define SM_REPAIR_VALID           (1u << 16)
#define SM_REPAIR_FUSED           (1u << 17)

#define SM_ALLOC_ADDR0_SHIFT      0u
#define SM_ALLOC_ADDR0_MASK       0x00003FFFu
#define SM_ALLOC_VALID0           (1u << 15)
#define SM_ALLOC_ADDR1_SHIFT      16u
#define SM_ALLOC_ADDR1_MASK       0x3FFF0000u
#define SM_ALLOC_VALID1           (1u << 31)

/* In-field engine */
#define SM_TE_CTRL_START          (1u << 0)
#define SM_TE_CTRL_ABORT          (1u << 1)
#define SM_TE_CTRL_PORT_SHIFT     4u
#define SM_TE_CTRL_PORT_MASK      0x00000030u
#define SM_TE_PORT_A              0u
#define SM_TE_PORT_B              1u
#define SM_TE_PORT_ALT            2u
#define SM_TE_SHARE_N_SHIFT       0u
#define SM_TE_SHARE_N_MASK        0x0000001Fu
#define SM_TE_SHARE_W_SHIFT       16u
#define SM_TE_SHARE_W_MASK        0x03FF0000u
#define SM_TE_ST_BUSY             (1u << 0)
#define SM_TE_ST_DONE             (1u << 1)
#define SM_TE_ST_FAIL             (1u << 2)
#define SM_TE_ST_ABORTED          (1u << 3)
#define SM_TE_ST_SESSION          (1u << 4)
#define SM_TE_ST_SLOT_SHIFT       8u
#define SM_TE_ST_SLOT_MASK        0x00000F00u
#define SM_TE_ST_ROM              (1u << 12)
#define SM_TE_FA_ADDR_MASK        0x00003FFFu
#define SM_TE_FA_BIT_SHIFT        14u
#define SM_TE_FA_BIT_MASK         0x001FC000u
#define SM_TE_FA_SLOT_SHIFT       21u
#define SM_TE_FA_SLOT_MASK        0x01E00000u
#define SM_TE_FA_PORT_B           (1u << 25)
#define SM_TE_FA_ROM              (1u << 26)
#define SM_TE_FA_VALID            (1u << 31)

/* ----------------------------------------------------------------------------
 * ROM slots (bit r of ROM_DONE, ROM_FAIL, ROM_UNSCHED, ROM_QTIMED,
 * ROM_TE_SLOTS, ROM_TE_FAIL and ROM_TE_QTIMED is ROM r)
 * ----------------------------------------------------------------------------
 */
#define SM_ROM_MASK               0x0000000Fu

/* TESTMODE and BD_ADDR name ROM r in SLOT[1:0] with their ROM bit set */
#define SM_ROM_SLOT_MASK          0x00000003u

/* ROM_CFG: WEIGHT, GROUP and ENABLE as in SLOT_CFG, reset with ENABLE clear */
#define SM_ROM_CFG_WEIGHT_SHIFT   SM_SLOT_CFG_WEIGHT_SHIFT
#define SM_ROM_CFG_WEIGHT_MASK    SM_SLOT_CFG_WEIGHT_MASK
#define SM_ROM_CFG_GROUP_SHIFT    SM_SLOT_CFG_GROUP_SHIFT
#define SM_ROM_CFG_GROUP_MASK     SM_SLOT_CFG_GROUP_MASK
#define SM_ROM_CFG_ENABLE         SM_SLOT_CFG_ENABLE
#define SM_ROM_CFG_RESET          0x00000001u

/* ROM_GEOM: words, width and read latency as in GEOM */
#define SM_ROM_GEOM_WORDS_SHIFT   SM_GEOM_WORDS_SHIFT
#define SM_ROM_GEOM_WORDS_MASK    SM_GEOM_WORDS_MASK
#define SM_ROM_GEOM_WIDTH_SHIFT   SM_GEOM_WIDTH_SHIFT
#define SM_ROM_GEOM_WIDTH_MASK    SM_GEOM_WIDTH_MASK
#define SM_ROM_GEOM_RD_LAT_SHIFT  SM_GEOM_RD_LAT_SHIFT
#define SM_ROM_GEOM_RD_LAT_MASK   SM_GEOM_RD_LAT_MASK

/* Signature register: CRC-32 polynomial, shifted left, from all ones */
#define SM_SIG_POLY               0x04C11DB7u
#define SM_SIG_INIT               0xFFFFFFFFu

/* One word read by the test enters the signature from bit 0 up. The word's
 * bits are given as bytes, bit i in byte i / 8. */
static inline uint32_t sm_rom_sig_word(uint32_t sig, const uint8_t *word, uint32_t width)
{
  for (uint32_t bit = 0u; bit < width; bit++) {
    uint32_t feedback = (sig >> 31) ^ ((uint32_t)(word[bit / 8u] >> (bit % 8u)) & 1u);
    sig = sig << 1;
    if (feedback) {
      sig ^= SM_SIG_POLY;
    }
  }
  return sig;
}

/* Expected ROM_EXP of a ROM image of n words (the up sweep, then the down
 * sweep), each word stride bytes apart. */
static inline uint32_t sm_rom_sig_image(const uint8_t *image, uint32_t n, uint32_t stride,
                                        uint32_t width)
{
  uint32_t sig = SM_SIG_INIT;
  for (uint32_t i = 0u; i < n; i++) {
    sig = sm_rom_sig_word(sig, image + stride * i, width);
  }
  for (uint32_t i = n; i > 0u; i--) {
    sig = sm_rom_sig_word(sig, image + stride * (i - 1u), width);
  }
  return sig;
}

/* Fuse record; a programmed bit reads 1 */
#define SM_FUSE_RECORDS           128u
#define SM_FUSE_COMMIT            (1u << 31)
#define SM_FUSE_CHECK_SHIFT       26u
#define SM_FUSE_CHECK_MASK        0x7C000000u
#define SM_FUSE_SLOT_SHIFT        22u
#define SM_FUSE_SLOT_MASK         0x03C00000u
#define SM_FUSE_KIND_COL          (1u << 21)
#define SM_FUSE_RSVD_MASK         0x001FC000u
#define SM_FUSE_INDEX_SHIFT       0u
#define SM_FUSE_INDEX_MASK        0x00003FFFu
#define SM_FUSE_INFO_MASK         0x03FFFFFFu

/* Record with its check field: the number of zeros in bits 25:0. */
static inline uint32_t sm_fuse_record(uint32_t slot, uint32_t is_col, uint32_t index)
{
  uint32_t info = SM_FIELD_SET(SM_FUSE_SLOT, slot) | (is_col ? SM_FUSE_KIND_COL : 0u) |
                  SM_FIELD_SET(SM_FUSE_INDEX, index);
  uint32_t zeros = 0u;
  for (uint32_t bit = 0u; bit < 26u; bit++) {
    zeros += ((info >> bit) & 1u) ^ 1u;
  }
  return SM_FUSE_COMMIT | SM_FIELD_SET(SM_FUSE_CHECK, zeros) | info;
}

#endif /* SM_REGS_H */
