#ifndef NV_VDEC_REGS_H
#define NV_VDEC_REGS_H

#include <stdint.h>

/* register offsets */
#define NV_VDEC_ID                  0x0000u
#define NV_VDEC_BUILD               0x0004u
#define NV_VDEC_MAX_SIZE            0x0008u
#define NV_VDEC_CTRL                0x0010u
#define NV_VDEC_STATUS              0x0014u
#define NV_VDEC_IRQ_STATUS          0x0018u
#define NV_VDEC_IRQ_ENABLE          0x001Cu
#define NV_VDEC_CTU_LIMIT           0x0020u
#define NV_VDEC_JOB_LIMIT           0x0024u
#define NV_VDEC_ERR_DROPPED         0x0028u
#define NV_VDEC_JOB_W(i)            (0x0100u + 4u * (uint32_t)(i))
#define NV_VDEC_JOB_COMMIT          0x0140u
#define NV_VDEC_CTX_BASE_LO(s)      (0x0200u + 8u * (uint32_t)(s))
#define NV_VDEC_CTX_BASE_HI(s)      (0x0204u + 8u * (uint32_t)(s))
#define NV_VDEC_COMP_W(i)           (0x0300u + 4u * (uint32_t)(i))
#define NV_VDEC_COMP_POP            0x0320u
#define NV_VDEC_ERR_W(i)            (0x0400u + 4u * (uint32_t)(i))
#define NV_VDEC_ERR_POP             0x0420u
#define NV_VDEC_PERF_CYCLES_LO      0x0500u
#define NV_VDEC_PERF_CYCLES_HI      0x0504u
#define NV_VDEC_PERF_CTUS_LO        0x0508u
#define NV_VDEC_PERF_CTUS_HI        0x050Cu
#define NV_VDEC_PERF_BINS_LO        0x0510u
#define NV_VDEC_PERF_BINS_HI        0x0514u
#define NV_VDEC_PERF_CABAC_BUSY_LO  0x0518u
#define NV_VDEC_PERF_CABAC_BUSY_HI  0x051Cu

#define NV_VDEC_JOB_WORDS           16u
#define NV_VDEC_COMP_WORDS          8u
#define NV_VDEC_ERR_WORDS           6u
#define NV_VDEC_QUEUE_DEPTH         16u
#define NV_VDEC_COMP_DEPTH          16u
#define NV_VDEC_ERR_DEPTH           64u

/* reset values */
#define NV_VDEC_ID_VALUE            0x4E560100u
#define NV_VDEC_CTU_LIMIT_RESET     0x00030D40u
#define NV_VDEC_JOB_LIMIT_RESET     0x04000000u

/* field access */
#define NV_VDEC_FIELD(value, shift, width) \
  (((uint32_t)(value) >> (shift)) & ((width) >= 32u ? 0xFFFFFFFFu : ((1u << (width)) - 1u)))

/* ID */
#define NV_VDEC_ID_MAGIC(v)         NV_VDEC_FIELD(v, 16, 16)
#define NV_VDEC_ID_MAJOR(v)         NV_VDEC_FIELD(v, 8, 8)
#define NV_VDEC_ID_MINOR(v)         NV_VDEC_FIELD(v, 0, 8)

/* BUILD and MAX_SIZE */
#define NV_VDEC_BUILD_NUM_STREAMS(v)    NV_VDEC_FIELD(v, 0, 8)
#define NV_VDEC_BUILD_MAX_BIT_DEPTH(v)  NV_VDEC_FIELD(v, 8, 4)
#define NV_VDEC_MAX_SIZE_WIDTH(v)       NV_VDEC_FIELD(v, 0, 16)
#define NV_VDEC_MAX_SIZE_HEIGHT(v)      NV_VDEC_FIELD(v, 16, 16)

/* CTRL */
#define NV_VDEC_CTRL_ENABLE         (1u << 0)

/* STATUS */
#define NV_VDEC_STATUS_JOBS(v)          NV_VDEC_FIELD(v, 0, 5)
#define NV_VDEC_STATUS_COMPLETIONS(v)   NV_VDEC_FIELD(v, 8, 5)
#define NV_VDEC_STATUS_ERRORS(v)        NV_VDEC_FIELD(v, 16, 7)
#define NV_VDEC_STATUS_QUEUE_FULL       (1u << 24)
#define NV_VDEC_STATUS_COMMIT_REFUSED   (1u << 25)
#define NV_VDEC_STATUS_BUSY             (1u << 26)

/* IRQ_STATUS and IRQ_ENABLE */
#define NV_VDEC_IRQ_COMPLETION      (1u << 0)
#define NV_VDEC_IRQ_ERROR           (1u << 1)
#define NV_VDEC_IRQ_ERROR_DROPPED   (1u << 2)
#define NV_VDEC_IRQ_COMMIT_REFUSED  (1u << 3)
#define NV_VDEC_IRQ_WATCHDOG        (1u << 4)
#define NV_VDEC_IRQ_FATAL           (1u << 5)
#define NV_VDEC_IRQ_ALL             0x3Fu

/* job record */
#define NV_VDEC_JOB_W0(stream, flags, tag) \
  (((uint32_t)(stream) & 0xFu) | (((uint32_t)(flags) & 0xFFu) << 8) | (((uint32_t)(tag) & 0xFFFFu) << 16))
#define NV_VDEC_JOB_FLAG_NEW_SEQUENCE   (1u << 0)
#define NV_VDEC_JOB_W10(width, height) \
  (((uint32_t)(width) & 0xFFFFu) | (((uint32_t)(height) & 0xFFFFu) << 16))
#define NV_VDEC_JOB_W9(pitch)       ((uint32_t)(pitch) & 0xFFFFu)
#define NV_VDEC_REF_ALIGN           256u
#define NV_VDEC_ADDR_LO(addr)       ((uint32_t)((uint64_t)(addr) & 0xFFFFFFFFu))
#define NV_VDEC_ADDR_HI(addr)       ((uint32_t)(((uint64_t)(addr) >> 32) & 0xFFu))

/* job record words */
#define NV_VDEC_JOB_W_TAG_STREAM    0u
#define NV_VDEC_JOB_W_DESC_LO       1u
#define NV_VDEC_JOB_W_DESC_HI       2u
#define NV_VDEC_JOB_W_LUMA_LO       3u
#define NV_VDEC_JOB_W_LUMA_HI       4u
#define NV_VDEC_JOB_W_CHROMA_LO     5u
#define NV_VDEC_JOB_W_CHROMA_HI     6u
#define NV_VDEC_JOB_W_MF_LO         7u
#define NV_VDEC_JOB_W_MF_HI         8u
#define NV_VDEC_JOB_W_PITCH         9u
#define NV_VDEC_JOB_W_MAX_SIZE      10u
#define NV_VDEC_JOB_W_REF_LO        11u
#define NV_VDEC_JOB_W_REF_HI        12u
#define NV_VDEC_JOB_W_REF_LUMA_SIZE 13u
#define NV_VDEC_JOB_W_REF_CHROMA_SIZE 14u
#define NV_VDEC_JOB_W_RESERVED      15u

/* bitstream descriptor in memory */
struct nv_vdec_descriptor {
  uint64_t buffer;
  uint32_t length;
  uint32_t flags;
  uint64_t next;
  uint64_t reserved;
};
#define NV_VDEC_DESC_LAST           (1u << 0)

/* completion record */
#define NV_VDEC_COMP_VALID(w0)          NV_VDEC_FIELD(w0, 0, 1)
#define NV_VDEC_COMP_STATUS(w0)         NV_VDEC_FIELD(w0, 1, 2)
#define NV_VDEC_COMP_DAMAGED(w0)        NV_VDEC_FIELD(w0, 3, 1)
#define NV_VDEC_COMP_STREAM(w0)         NV_VDEC_FIELD(w0, 4, 4)
#define NV_VDEC_COMP_TAG(w0)            NV_VDEC_FIELD(w0, 16, 16)
#define NV_VDEC_COMP_DPB_SLOT(w2)       NV_VDEC_FIELD(w2, 0, 4)
#define NV_VDEC_COMP_OUTPUT_FLAG(w2)    NV_VDEC_FIELD(w2, 4, 1)
#define NV_VDEC_COMP_IRAP(w2)           NV_VDEC_FIELD(w2, 5, 1)
#define NV_VDEC_COMP_NO_OUTPUT_PRIOR(w2) NV_VDEC_FIELD(w2, 6, 1)
#define NV_VDEC_COMP_NOT_STORED(w2)     NV_VDEC_FIELD(w2, 7, 1)
#define NV_VDEC_COMP_MAX_REORDER(w2)    NV_VDEC_FIELD(w2, 8, 4)
#define NV_VDEC_COMP_MAX_DEC_BUF_M1(w2) NV_VDEC_FIELD(w2, 12, 4)
#define NV_VDEC_COMP_RELEASE_MASK(w2)   NV_VDEC_FIELD(w2, 16, 16)
#define NV_VDEC_COMP_CONF_LEFT(w4)      NV_VDEC_FIELD(w4, 0, 16)
#define NV_VDEC_COMP_CONF_RIGHT(w4)     NV_VDEC_FIELD(w4, 16, 16)
#define NV_VDEC_COMP_CONF_TOP(w5)       NV_VDEC_FIELD(w5, 0, 16)
#define NV_VDEC_COMP_CONF_BOTTOM(w5)    NV_VDEC_FIELD(w5, 16, 16)
#define NV_VDEC_COMP_ERRORS(w6)         NV_VDEC_FIELD(w6, 0, 16)
#define NV_VDEC_COMP_CONCEALED(w6)      NV_VDEC_FIELD(w6, 16, 16)

enum nv_vdec_comp_status {
  NV_VDEC_DONE_DECODED = 0,
  NV_VDEC_DONE_NO_PICTURE = 1,
  NV_VDEC_DONE_SKIPPED = 2,
  NV_VDEC_DONE_ABORTED = 3
};

/* error record */
#define NV_VDEC_ERR_VALID(w0)       NV_VDEC_FIELD(w0, 0, 1)
#define NV_VDEC_ERR_CLASS(w0)       NV_VDEC_FIELD(w0, 1, 4)
#define NV_VDEC_ERR_STREAM(w0)      NV_VDEC_FIELD(w0, 8, 4)
#define NV_VDEC_ERR_DETAIL(w0)      NV_VDEC_FIELD(w0, 16, 8)
#define NV_VDEC_ERR_SOURCE(w0)      NV_VDEC_FIELD(w0, 24, 8)
#define NV_VDEC_ERR_TAG(w1)         NV_VDEC_FIELD(w1, 0, 16)
#define NV_VDEC_ERR_SLICE_ADDR(w3)  NV_VDEC_FIELD(w3, 0, 16)
#define NV_VDEC_ERR_CTU_ADDR(w3)    NV_VDEC_FIELD(w3, 16, 16)

enum nv_vdec_err_class {
  NV_VDEC_ERR_SYNTAX_RANGE = 0,
  NV_VDEC_ERR_CABAC_OFFSET = 1,
  NV_VDEC_ERR_END_OF_SLICE = 2,
  NV_VDEC_ERR_RBSP_LEFTOVER = 3,
  NV_VDEC_ERR_CTU_BITS = 4,
  NV_VDEC_ERR_TRUNCATED = 5,
  NV_VDEC_ERR_REF_MISSING = 6,
  NV_VDEC_ERR_PARAM_SET = 7,
  NV_VDEC_ERR_SLICE_ORDER = 8,
  NV_VDEC_ERR_UNSUPPORTED = 9,
  NV_VDEC_ERR_WATCHDOG = 10,
  NV_VDEC_ERR_BUS = 11
};

enum nv_vdec_err_source {
  NV_VDEC_SRC_AXI = 0,
  NV_VDEC_SRC_BSDMA = 1,
  NV_VDEC_SRC_HDR = 2,
  NV_VDEC_SRC_CTU = 3,
  NV_VDEC_SRC_RESID = 4,
  NV_VDEC_SRC_MVD = 5,
  NV_VDEC_SRC_ITQ = 6,
  NV_VDEC_SRC_INTER = 7,
  NV_VDEC_SRC_INTRA = 8,
  NV_VDEC_SRC_DBF = 9,
  NV_VDEC_SRC_SAO = 10,
  NV_VDEC_SRC_CTL_CTU_WATCHDOG = 11,
  NV_VDEC_SRC_CTL_JOB_LIMIT = 12,
  NV_VDEC_SRC_CTL_CONCEAL = 13
};

/* detail of a BUS record from nv_axi: port, kind and response */
#define NV_VDEC_BUS_PORT(detail)    NV_VDEC_FIELD(detail, 4, 3)
#define NV_VDEC_BUS_KIND(detail)    NV_VDEC_FIELD(detail, 2, 2)
#define NV_VDEC_BUS_RESP(detail)    NV_VDEC_FIELD(detail, 0, 2)

enum nv_vdec_bus_port {
  NV_VDEC_BUS_PORT_BITSTREAM = 0,
  NV_VDEC_BUS_PORT_DESCRIPTOR = 1,
  NV_VDEC_BUS_PORT_PARAM_READ = 2,
  NV_VDEC_BUS_PORT_MOTION_READ = 3,
  NV_VDEC_BUS_PORT_REFERENCE = 4,
  NV_VDEC_BUS_PORT_PICTURE = 5,
  NV_VDEC_BUS_PORT_MOTION_WRITE = 6,
  NV_VDEC_BUS_PORT_PARAM_WRITE = 7
};

enum nv_vdec_bus_kind {
  NV_VDEC_BUS_READ_RESPONSE = 0,
  NV_VDEC_BUS_WRITE_RESPONSE = 1,
  NV_VDEC_BUS_WRITE_DROPPED = 2
};

/* detail of a WATCHDOG record from nv_ctl */
#define NV_VDEC_WATCHDOG_CTU        1u
#define NV_VDEC_WATCHDOG_JOB        2u

#endif
