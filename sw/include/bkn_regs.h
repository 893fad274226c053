/* Baikonur-TBR register map */

#ifndef BKN_REGS_H
#define BKN_REGS_H

/* Register offsets from the APB base */
#define BKN_ID                    0x000u
#define BKN_VERSION               0x004u
#define BKN_CTRL                  0x008u
#define BKN_STATUS                0x00Cu
#define BKN_IRQ_STATUS            0x010u
#define BKN_IRQ_ENABLE            0x014u
#define BKN_RING_BASE_LO          0x020u
#define BKN_RING_BASE_HI          0x024u
#define BKN_RING_SIZE             0x028u
#define BKN_RING_HEAD             0x02Cu
#define BKN_RING_TAIL             0x030u
#define BKN_PASS_DONE_COUNT       0x040u
#define BKN_DESC_ERROR_COUNT      0x044u
#define BKN_ABORT_COUNT           0x048u
#define BKN_SEGMENT_COUNT         0x04Cu
#define BKN_LAST_PASS_ID          0x050u
#define BKN_ERROR_INFO            0x054u
#define BKN_QOS                   0x060u
#define BKN_QOS_OVERRIDE          0x064u
#define BKN_PERF_TRIANGLES        0x080u
#define BKN_PERF_CULLED           0x084u
#define BKN_PERF_HITS             0x088u
#define BKN_PERF_QUADS            0x08Cu
#define BKN_PERF_TILES            0x090u
#define BKN_PERF_HIZ_REJECTS      0x094u
#define BKN_PERF_PARKED           0x098u
#define BKN_PERF_CREDIT_STALLS    0x09Cu
#define BKN_PERF_SHADER_STALLS    0x0A0u
#define BKN_PERF_STREAM_STALLS    0x0A4u
#define BKN_PERF_READ_BEATS       0x0A8u
#define BKN_PERF_WRITE_BEATS      0x0ACu
#define BKN_PERF_BUSY_CLOCKS      0x0B0u

/* Fixed values */
#define BKN_ID_VALUE              0x424B4E31u
#define BKN_VERSION_VALUE         0x00010000u
#define BKN_VERSION_MAJOR_SHIFT   16u
#define BKN_VERSION_MAJOR_MASK    0xFFFF0000u
#define BKN_VERSION_MINOR_SHIFT   0u
#define BKN_VERSION_MINOR_MASK    0x0000FFFFu

/* CTRL */
#define BKN_CTRL_ENABLE_SHIFT     0u
#define BKN_CTRL_ENABLE_MASK      0x00000001u
#define BKN_CTRL_ABORT_SHIFT      1u
#define BKN_CTRL_ABORT_MASK       0x00000002u

/* STATUS */
#define BKN_STATUS_BUSY_SHIFT       0u
#define BKN_STATUS_BUSY_MASK        0x00000001u
#define BKN_STATUS_BINNING_SHIFT    1u
#define BKN_STATUS_BINNING_MASK     0x00000002u
#define BKN_STATUS_RENDERING_SHIFT  2u
#define BKN_STATUS_RENDERING_MASK   0x00000004u
#define BKN_STATUS_ABORTING_SHIFT   3u
#define BKN_STATUS_ABORTING_MASK    0x00000008u
#define BKN_STATUS_FETCHING_SHIFT   4u
#define BKN_STATUS_FETCHING_MASK    0x00000010u

/* IRQ_STATUS and IRQ_ENABLE share one layout */
#define BKN_IRQ_PASS_DONE_SHIFT       0u
#define BKN_IRQ_PASS_DONE_MASK        0x00000001u
#define BKN_IRQ_DESC_ERROR_SHIFT      1u
#define BKN_IRQ_DESC_ERROR_MASK       0x00000002u
#define BKN_IRQ_BUS_ERROR_SHIFT       2u
#define BKN_IRQ_BUS_ERROR_MASK        0x00000004u
#define BKN_IRQ_PROTOCOL_ERROR_SHIFT  3u
#define BKN_IRQ_PROTOCOL_ERROR_MASK   0x00000008u
#define BKN_IRQ_ABORT_DONE_SHIFT      4u
#define BKN_IRQ_ABORT_DONE_MASK       0x00000010u
#define BKN_IRQ_SEGMENT_DONE_SHIFT    5u
#define BKN_IRQ_SEGMENT_DONE_MASK     0x00000020u
#define BKN_IRQ_STRIP_DONE_SHIFT      6u
#define BKN_IRQ_STRIP_DONE_MASK       0x00000040u
#define BKN_IRQ_ALL_MASK              0x0000007Fu

/* Ring registers */
#define BKN_RING_BASE_LO_ADDR_SHIFT   8u
#define BKN_RING_BASE_LO_ADDR_MASK    0xFFFFFF00u
#define BKN_RING_BASE_HI_ADDR_SHIFT   0u
#define BKN_RING_BASE_HI_ADDR_MASK    0x000000FFu
#define BKN_RING_SIZE_SHIFT           0u
#define BKN_RING_SIZE_MASK            0x0000FFFFu
#define BKN_RING_HEAD_SHIFT           0u
#define BKN_RING_HEAD_MASK            0x0000FFFFu
#define BKN_RING_TAIL_SHIFT           0u
#define BKN_RING_TAIL_MASK            0x0000FFFFu

/* ERROR_INFO */
#define BKN_ERROR_INFO_STREAM_SHIFT   0u
#define BKN_ERROR_INFO_STREAM_MASK    0x00000007u
#define BKN_ERROR_INFO_MANAGER_SHIFT  8u
#define BKN_ERROR_INFO_MANAGER_MASK   0x00000100u
#define BKN_ERROR_INFO_RESP_SHIFT     16u
#define BKN_ERROR_INFO_RESP_MASK      0x00030000u
#define BKN_ERROR_INFO_VALID_SHIFT    31u
#define BKN_ERROR_INFO_VALID_MASK     0x80000000u

/* Streams as reported in ERROR_INFO */
#define BKN_STREAM_CMD                0u
#define BKN_STREAM_LIST               1u
#define BKN_STREAM_LOAD               2u
#define BKN_STREAM_BIN                3u
#define BKN_STREAM_STORE              4u
#define BKN_STREAM_FLUSH              5u

/* QOS: one 4-bit field per AXI ID */
#define BKN_QOS_ID0_SHIFT             0u
#define BKN_QOS_ID0_MASK              0x0000000Fu
#define BKN_QOS_ID1_SHIFT             4u
#define BKN_QOS_ID1_MASK              0x000000F0u
#define BKN_QOS_ID2_SHIFT             8u
#define BKN_QOS_ID2_MASK              0x00000F00u
#define BKN_QOS_ID8_SHIFT             12u
#define BKN_QOS_ID8_MASK              0x0000F000u
#define BKN_QOS_ID9_SHIFT             16u
#define BKN_QOS_ID9_MASK              0x000F0000u
#define BKN_QOS_ID10_SHIFT            20u
#define BKN_QOS_ID10_MASK             0x00F00000u

/* QOS_OVERRIDE: one bit per QOS field */
#define BKN_QOS_OVERRIDE_ID0_MASK     0x00000001u
#define BKN_QOS_OVERRIDE_ID1_MASK     0x00000002u
#define BKN_QOS_OVERRIDE_ID2_MASK     0x00000004u
#define BKN_QOS_OVERRIDE_ID8_MASK     0x00000008u
#define BKN_QOS_OVERRIDE_ID9_MASK     0x00000010u
#define BKN_QOS_OVERRIDE_ID10_MASK    0x00000020u
#define BKN_QOS_OVERRIDE_MASK         0x0000003Fu

/* Reset values other than 0 */
#define BKN_RING_SIZE_RESET           0x00000001u
#define BKN_QOS_RESET                 0x004C0480u

#endif /* BKN_REGS_H */
