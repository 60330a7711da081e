/* Velletri-MUD registers and memory records */

#ifndef VMD_REGS_H
#define VMD_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Identification */
#define VMD_ID_VALUE            0x564D4455u
#define VMD_VERSION_VALUE       0x00020000u

/* Register offsets (bytes) */
#define VMD_REG_ID              0x000u
#define VMD_REG_VERSION         0x004u
#define VMD_REG_CTRL            0x008u
#define VMD_REG_STATUS          0x00Cu
#define VMD_REG_DESC_BASE_LO    0x010u
#define VMD_REG_DESC_BASE_HI    0x014u
#define VMD_REG_DESC_SIZE       0x018u
#define VMD_REG_DESC_PROD       0x01Cu
#define VMD_REG_DESC_CONS       0x020u
#define VMD_REG_CPL_BASE_LO     0x024u
#define VMD_REG_CPL_BASE_HI     0x028u
#define VMD_REG_CPL_SIZE        0x02Cu
#define VMD_REG_CPL_PROD        0x030u
#define VMD_REG_CPL_CONS        0x034u
#define VMD_REG_IRQ_STATUS      0x038u
#define VMD_REG_IRQ_ENABLE      0x03Cu
#define VMD_REG_LAST_TAG        0x040u
#define VMD_REG_LAST_STATUS     0x044u
#define VMD_REG_CNT_JOBS        0x048u
#define VMD_REG_CNT_DESC_INV    0x04Cu
#define VMD_REG_CNT_READ_ERR    0x050u
#define VMD_REG_CNT_WRITE_ERR   0x054u
#define VMD_REG_CNT_ABORTED     0x058u
#define VMD_REG_CNT_PIVOT       0x05Cu
#define VMD_REG_CNT_CLEAR       0x060u
#define VMD_REG_AXI_ATTR        0x064u

/* CTRL */
#define VMD_CTRL_ENABLE_SHIFT   0
#define VMD_CTRL_ENABLE_MASK    0x00000001u
#define VMD_CTRL_ABORT_SHIFT    1
#define VMD_CTRL_ABORT_MASK     0x00000002u

/* STATUS */
#define VMD_STATUS_IDLE_SHIFT       0
#define VMD_STATUS_IDLE_MASK        0x00000001u
#define VMD_STATUS_BUSY_SHIFT       1
#define VMD_STATUS_BUSY_MASK        0x00000002u
#define VMD_STATUS_ABORT_DONE_SHIFT 2
#define VMD_STATUS_ABORT_DONE_MASK  0x00000004u
#define VMD_STATUS_HALTED_SHIFT     3
#define VMD_STATUS_HALTED_MASK      0x00000008u
#define VMD_STATUS_FATAL_SHIFT      4
#define VMD_STATUS_FATAL_MASK       0x00000030u
#define VMD_STATUS_FINDEX_SHIFT     16
#define VMD_STATUS_FINDEX_MASK      0xFFFF0000u

/* Fatal causes in STATUS */
#define VMD_FATAL_W             2
#define VMD_FATAL_NONE          0u
#define VMD_FATAL_DESC_READ     1u
#define VMD_FATAL_CPL_WRITE     2u

/* Ring size (log2 of the entry count) and index width */
#define VMD_RING_LOG2_W         4
#define VMD_RING_LOG2_MIN       1
#define VMD_RING_LOG2_MAX       15
#define VMD_RING_IDX_W          16

/* IRQ_STATUS and IRQ_ENABLE */
#define VMD_IRQ_W               4
#define VMD_IRQ_JOB_DONE_SHIFT   0
#define VMD_IRQ_JOB_DONE_MASK    0x00000001u
#define VMD_IRQ_JOB_ERROR_SHIFT  1
#define VMD_IRQ_JOB_ERROR_MASK   0x00000002u
#define VMD_IRQ_ABORT_DONE_SHIFT 2
#define VMD_IRQ_ABORT_DONE_MASK  0x00000004u
#define VMD_IRQ_FATAL_SHIFT      3
#define VMD_IRQ_FATAL_MASK       0x00000008u

/* LAST_STATUS */
#define VMD_LAST_STATUS_SHIFT   0
#define VMD_LAST_STATUS_MASK    0x000000FFu
#define VMD_LAST_DETAIL_SHIFT   8
#define VMD_LAST_DETAIL_MASK    0x0000FF00u
#define VMD_LAST_PIVOT_SHIFT    16
#define VMD_LAST_PIVOT_MASK     0x00010000u

/* CNT_CLEAR, one bit per counter */
#define VMD_CNT_N               6
#define VMD_CNT_JOBS_SHIFT      0
#define VMD_CNT_JOBS_MASK       0x00000001u
#define VMD_CNT_DESC_INV_SHIFT  1
#define VMD_CNT_DESC_INV_MASK   0x00000002u
#define VMD_CNT_READ_ERR_SHIFT  2
#define VMD_CNT_READ_ERR_MASK   0x00000004u
#define VMD_CNT_WRITE_ERR_SHIFT 3
#define VMD_CNT_WRITE_ERR_MASK  0x00000008u
#define VMD_CNT_ABORTED_SHIFT   4
#define VMD_CNT_ABORTED_MASK    0x00000010u
#define VMD_CNT_PIVOT_SHIFT     5
#define VMD_CNT_PIVOT_MASK      0x00000020u

/* AXI_ATTR */
#define VMD_ATTR_ARCACHE_SHIFT  0
#define VMD_ATTR_ARCACHE_MASK   0x0000000Fu
#define VMD_ATTR_ARPROT_SHIFT   4
#define VMD_ATTR_ARPROT_MASK    0x00000070u
#define VMD_ATTR_AWCACHE_SHIFT  8
#define VMD_ATTR_AWCACHE_MASK   0x00000F00u
#define VMD_ATTR_AWPROT_SHIFT   12
#define VMD_ATTR_AWPROT_MASK    0x00007000u
#define VMD_ATTR_RESET          0x00000303u

/*
 * Component-carrier contexts. Context c has its own page of registers at
 * c * VMD_CTX_PAGE_BYTES, with every register at its context 0 offset.
 * ID, VERSION and AXI_ATTR exist in page 0 only.
 */
#define VMD_CTX_MAX             4
#define VMD_CTX_W               2
#define VMD_CTX_PAGE_BYTES      0x100u
#define VMD_CTX_PAGE_SHIFT      8
#define VMD_REG_SLICE_PRBS      0x068u
#define VMD_REG_WEIGHT          0x06Cu

/* SLICE_PRBS and WEIGHT */
#define VMD_CTX_SLICE_PRBS_SHIFT 0
#define VMD_CTX_SLICE_PRBS_MASK  0x000001FFu
#define VMD_CTX_WEIGHT_SHIFT     0
#define VMD_CTX_WEIGHT_MASK      0x0000000Fu
#define VMD_CTX_WEIGHT_MIN       1
#define VMD_CTX_WEIGHT_MAX       15

/* Offset of register REG in the page of context CTX */
#define VMD_CTX_REG(ctx, reg)   ((uint32_t)(ctx) * VMD_CTX_PAGE_BYTES + (reg))

/* AXI responses, as reported in DETAIL */
#define VMD_RESP_OKAY           0u
#define VMD_RESP_EXOKAY         1u
#define VMD_RESP_SLVERR         2u
#define VMD_RESP_DECERR         3u

/*
 * Descriptor: 512 bytes, little-endian. A field starts at bit SHIFT of byte
 * BYTE and is BITS wide. Array fields give the first element, and element
 * i sits BITS * i bits further on.
 */
#define VMD_DESC_BYTES          512
#define VMD_DESC_W              4096
#define VMD_DESC_BEATS          8

#define VMD_D_TAG_BYTE          0
#define VMD_D_TAG_SHIFT         0
#define VMD_D_TAG_BITS          32
#define VMD_D_MODE_BYTE         4
#define VMD_D_MODE_SHIFT        0
#define VMD_D_MODE_BITS         2
#define VMD_D_ITERS_BYTE        4
#define VMD_D_ITERS_SHIFT       2
#define VMD_D_ITERS_BITS        3
#define VMD_D_WHITEN_BYTE       4
#define VMD_D_WHITEN_SHIFT      5
#define VMD_D_WHITEN_BITS       1
#define VMD_D_BLOCK_BYTE        4
#define VMD_D_BLOCK_SHIFT       6
#define VMD_D_BLOCK_BITS        2
#define VMD_D_TIME_MODE_BYTE    5
#define VMD_D_TIME_MODE_SHIFT   0
#define VMD_D_TIME_MODE_BITS    1
#define VMD_D_EST_COUNT_BYTE    5
#define VMD_D_EST_COUNT_SHIFT   1
#define VMD_D_EST_COUNT_BITS    3
#define VMD_D_ANTENNAS_BYTE     8
#define VMD_D_ANTENNAS_SHIFT    0
#define VMD_D_ANTENNAS_BITS     8
#define VMD_D_LAYERS_BYTE       9
#define VMD_D_LAYERS_SHIFT      0
#define VMD_D_LAYERS_BITS       8
#define VMD_D_PRB_START_BYTE    12
#define VMD_D_PRB_START_SHIFT   0
#define VMD_D_PRB_START_BITS    9
#define VMD_D_PRB_COUNT_BYTE    14
#define VMD_D_PRB_COUNT_SHIFT   0
#define VMD_D_PRB_COUNT_BITS    9
#define VMD_D_SYMBOL_MASK_BYTE  16
#define VMD_D_SYMBOL_MASK_SHIFT 0
#define VMD_D_SYMBOL_MASK_BITS  14
#define VMD_D_SYMBOL_STRIDE_BYTE  24
#define VMD_D_SYMBOL_STRIDE_SHIFT 0
#define VMD_D_SYMBOL_STRIDE_BITS  32
#define VMD_D_SAMPLE_BASE_BYTE  32
#define VMD_D_SAMPLE_BASE_SHIFT 0
#define VMD_D_SAMPLE_BASE_BITS  64
#define VMD_D_CHANNEL_BASE_BYTE  40
#define VMD_D_CHANNEL_BASE_SHIFT 0
#define VMD_D_CHANNEL_BASE_BITS  64
#define VMD_D_SINR_BASE_BYTE    48
#define VMD_D_SINR_BASE_SHIFT   0
#define VMD_D_SINR_BASE_BITS    64
#define VMD_D_SYMBOL_CFG_BYTE   64
#define VMD_D_SYMBOL_CFG_SHIFT  0
#define VMD_D_SYMBOL_CFG_BITS   16
#define VMD_D_LAYER_MOD_BYTE    96
#define VMD_D_LAYER_MOD_SHIFT   0
#define VMD_D_LAYER_MOD_BITS    4
#define VMD_D_LAYER_UE_BYTE     104
#define VMD_D_LAYER_UE_SHIFT    0
#define VMD_D_LAYER_UE_BITS     4
#define VMD_D_LLR_BASE_BYTE     128
#define VMD_D_LLR_BASE_SHIFT    0
#define VMD_D_LLR_BASE_BITS     64
#define VMD_D_NOISE_BYTE        256
#define VMD_D_NOISE_SHIFT       0
#define VMD_D_NOISE_BITS        32

/* Descriptor codes */
#define VMD_MODE_DIRECT         0u
#define VMD_MODE_ITERATIVE      1u
#define VMD_BLOCK_1PRB          0u
#define VMD_BLOCK_2PRB          1u
#define VMD_BLOCK_4PRB          2u
#define VMD_TIME_HOLD           0u
#define VMD_TIME_INTERP         1u
#define VMD_MOD_QPSK            1u
#define VMD_MOD_16QAM           2u
#define VMD_MOD_64QAM           3u
#define VMD_MOD_256QAM          4u
#define VMD_INTERP_ONE          32768u

/* Job limits */
#define VMD_MAX_ANT             64
#define VMD_MIN_ANT             8
#define VMD_MAX_LAYERS          16
#define VMD_MAX_UES             16
#define VMD_CARRIER_PRBS        273
#define VMD_SYMBOLS             14
#define VMD_RE_PER_PRB          12
#define VMD_MAX_EST             4
#define VMD_CHAN_ROW_BYTES      64

/* Completion record: one 64-byte beat, fields as in the descriptor */
#define VMD_CPL_BYTES           64
#define VMD_C_TAG_BYTE          0
#define VMD_C_TAG_SHIFT         0
#define VMD_C_TAG_BITS          32
#define VMD_C_STATUS_BYTE       4
#define VMD_C_STATUS_SHIFT      0
#define VMD_C_STATUS_BITS       8
#define VMD_C_DETAIL_BYTE       5
#define VMD_C_DETAIL_SHIFT      0
#define VMD_C_DETAIL_BITS       8
#define VMD_C_FLAGS_BYTE        6
#define VMD_C_FLAGS_SHIFT       0
#define VMD_C_FLAGS_BITS        8
#define VMD_C_DESC_INDEX_BYTE   8
#define VMD_C_DESC_INDEX_SHIFT  0
#define VMD_C_DESC_INDEX_BITS   16
#define VMD_C_PIVOT_BLOCKS_BYTE  12
#define VMD_C_PIVOT_BLOCKS_SHIFT 0
#define VMD_C_PIVOT_BLOCKS_BITS  32
#define VMD_C_ERROR_ADDR_BYTE   16
#define VMD_C_ERROR_ADDR_SHIFT  0
#define VMD_C_ERROR_ADDR_BITS   64
#define VMD_C_LLR_BYTES_BYTE    24
#define VMD_C_LLR_BYTES_SHIFT   0
#define VMD_C_LLR_BYTES_BITS    32
#define VMD_C_CYCLES_BYTE       28
#define VMD_C_CYCLES_SHIFT      0
#define VMD_C_CYCLES_BITS       32
#define VMD_C_FLAG_PIVOT_SHIFT  0
#define VMD_C_FLAG_PIVOT_MASK   0x01u

/* Completion status codes */
#define VMD_STATUS_W            8
#define VMD_ST_OK               0u
#define VMD_ST_DESC_INVALID     1u
#define VMD_ST_READ_ERROR       2u
#define VMD_ST_WRITE_ERROR      3u
#define VMD_ST_ABORTED          4u

/* Invalid-descriptor field codes, checked in this order */
#define VMD_FIELD_W             8
#define VMD_FIELD_NONE          0u
#define VMD_FIELD_MODE          1u
#define VMD_FIELD_ITERS         2u
#define VMD_FIELD_BLOCK         3u
#define VMD_FIELD_TIME_MODE     4u
#define VMD_FIELD_EST_COUNT     5u
#define VMD_FIELD_ANTENNAS      6u
#define VMD_FIELD_LAYERS        7u
#define VMD_FIELD_PRB           8u
#define VMD_FIELD_SYMBOL_MASK   9u
#define VMD_FIELD_SYMBOL_CFG    10u
#define VMD_FIELD_LAYER_MOD     11u
#define VMD_FIELD_LAYER_UE      12u
#define VMD_FIELD_STRIDE        13u
#define VMD_FIELD_UNSUPPORTED   14u

/* DETAIL of READ_ERROR and WRITE_ERROR: {stream, resp} */
#define VMD_DETAIL_RESP_SHIFT   0
#define VMD_DETAIL_RESP_MASK    0x03u
#define VMD_DETAIL_STREAM_SHIFT 2
#define VMD_DETAIL_STREAM_MASK  0x0Cu
#define VMD_STREAM_W            2
#define VMD_STREAM_DESC         0u
#define VMD_STREAM_CHAN         1u
#define VMD_STREAM_DATA         2u
#define VMD_STREAM_WRITE        3u

/* SINR report: one record per channel block */
#define VMD_SINR_RECORD_BYTES   32
#define VMD_SINR_W              16

/* Layout checks that work in C and C++ */
#if defined(__cplusplus)
#define VMD_STATIC_ASSERT(condition, message) static_assert(condition, message)
#else
#define VMD_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

/* Completion record as a structure */
struct vmd_cpl {
  uint32_t tag;
  uint8_t  status;
  uint8_t  detail;
  uint8_t  flags;
  uint8_t  reserved0;
  uint16_t desc_index;
  uint16_t reserved1;
  uint32_t pivot_blocks;
  uint64_t error_addr;
  uint32_t llr_bytes;
  uint32_t cycles;
  uint8_t  reserved2[32];
};

VMD_STATIC_ASSERT(sizeof(struct vmd_cpl) == VMD_CPL_BYTES, "completion record size");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, status) == VMD_C_STATUS_BYTE, "STATUS offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, detail) == VMD_C_DETAIL_BYTE, "DETAIL offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, flags) == VMD_C_FLAGS_BYTE, "FLAGS offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, desc_index) == VMD_C_DESC_INDEX_BYTE, "DESC_INDEX offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, pivot_blocks) == VMD_C_PIVOT_BLOCKS_BYTE,
                  "PIVOT_BLOCKS offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, error_addr) == VMD_C_ERROR_ADDR_BYTE, "ERROR_ADDR offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, llr_bytes) == VMD_C_LLR_BYTES_BYTE, "LLR_BYTES offset");
VMD_STATIC_ASSERT(offsetof(struct vmd_cpl, cycles) == VMD_C_CYCLES_BYTE, "CYCLES offset");

#endif
