/* Murree-DPU register map */

#ifndef MDP_REGS_H
#define MDP_REGS_H

/* Global registers */
#define MDP_ID                 0x000u
#define MDP_VERSION            0x004u
#define MDP_GO                 0x008u
#define MDP_COMMIT_STATUS      0x00Cu
#define MDP_REJECT_CAUSE(o)    (0x010u + 4u * (o))
#define MDP_ACTIVE_OWNERS      0x01Cu
#define MDP_IRQ_STATUS         0x020u
#define MDP_IRQ_ENABLE         0x024u
#define MDP_QOS                0x028u
#define MDP_UNDERFLOW_COUNT(k) (0x030u + 4u * (k))
#define MDP_BUS_ERROR_COUNT(l) (0x040u + 4u * (l))
#define MDP_CRC_RESULT(k)      (0x050u + 4u * (k))
#define MDP_FRAME_COUNT(k)     (0x058u + 4u * (k))
#define MDP_WB_STATUS          0x060u
#define MDP_STARVE_COUNT(l)    (0x070u + 4u * (l))

#define MDP_ID_VALUE           0x4D445055u
#define MDP_VERSION_VALUE      0x00010001u

/* Owners */
#define MDP_OWNER_OUT0         0u
#define MDP_OWNER_OUT1         1u
#define MDP_OWNER_WB           2u
#define MDP_OWNER_NONE         3u

/* GO */
#define MDP_GO_OUT(k)          (1u << (k))
#define MDP_GO_WB              (1u << 2)

/* COMMIT_STATUS */
#define MDP_COMMIT_STATUS_READY(o)   (1u << (o))
#define MDP_COMMIT_STATUS_GOOD(o)    (1u << (4 + (o)))
#define MDP_COMMIT_STATUS_COPY(o)    (1u << (8 + (o)))
#define MDP_COMMIT_STATUS_RUNNING(k) (1u << (12 + (k)))
#define MDP_COMMIT_STATUS_WB_BUSY    (1u << 14)

/* REJECT_CAUSE rule bits */
#define MDP_RULE_TIMING        (1u << 0)
#define MDP_RULE_COMMIT_LINE   (1u << 1)
#define MDP_RULE_FORMAT        (1u << 2)
#define MDP_RULE_SCALE         (1u << 3)
#define MDP_RULE_PITCH         (1u << 4)
#define MDP_RULE_ALIGN         (1u << 5)
#define MDP_RULE_FETCH_BUDGET  (1u << 6)
#define MDP_RULE_LINE_WORK     (1u << 7)
#define MDP_RULE_WINDOW        (1u << 8)
#define MDP_RULE_OWNERSHIP     (1u << 9)
#define MDP_RULE_RINGS         (1u << 10)
#define MDP_RULE_THRESHOLDS    (1u << 11)
#define MDP_RULE_ROTATION      (1u << 12)
#define MDP_RULE_STRIPS        (1u << 13)
#define MDP_REJECT_LAYERS_SHIFT 16
#define MDP_REJECT_LAYERS_MASK (0xFu << 16)

/* QOS */
#define MDP_QOS_NORMAL_SHIFT   0
#define MDP_QOS_URGENT_SHIFT   4
#define MDP_QOS_WRITE_SHIFT    8

/* Interrupt bits */
#define MDP_IRQ_COMMIT(o)      (1u << (o))
#define MDP_IRQ_REJECT(o)      (1u << (3 + (o)))
#define MDP_IRQ_FRAME(k)       (1u << (6 + (k)))
#define MDP_IRQ_UNDERFLOW(k)   (1u << (8 + (k)))
#define MDP_IRQ_BUS_ERROR(l)   (1u << (10 + (l)))
#define MDP_IRQ_WB_DONE        (1u << 14)
#define MDP_IRQ_WB_OVERFLOW    (1u << 15)
#define MDP_IRQ_WB_ERROR       (1u << 16)
#define MDP_IRQ_WB_SKIP        (1u << 17)
#define MDP_IRQ_CRC_MISMATCH(k) (1u << (18 + (k)))
#define MDP_IRQ_FROZEN(k)      (1u << (20 + (k)))
#define MDP_IRQ_STARVE(l)      (1u << (22 + (l)))

/* WB_STATUS */
#define MDP_WB_STATUS_BUSY     (1u << 0)
#define MDP_WB_STATUS_DONE     (1u << 1)
#define MDP_WB_STATUS_OVERFLOW (1u << 2)
#define MDP_WB_STATUS_ERROR    (1u << 3)
#define MDP_WB_STATUS_SKIPPED  (1u << 4)

/* Output bank k */
#define MDP_OUT_BASE(k)        (0x100u + 0x80u * (k))
#define MDP_OUT_CTRL(k)        (MDP_OUT_BASE(k) + 0x00u)
#define MDP_OUT_HTIMING0(k)    (MDP_OUT_BASE(k) + 0x04u)
#define MDP_OUT_HTIMING1(k)    (MDP_OUT_BASE(k) + 0x08u)
#define MDP_OUT_VTIMING0(k)    (MDP_OUT_BASE(k) + 0x0Cu)
#define MDP_OUT_VTIMING1(k)    (MDP_OUT_BASE(k) + 0x10u)
#define MDP_OUT_VTIMING2(k)    (MDP_OUT_BASE(k) + 0x14u)
#define MDP_OUT_COMMIT_LINE(k) (MDP_OUT_BASE(k) + 0x18u)
#define MDP_OUT_LINE_BUDGET(k) (MDP_OUT_BASE(k) + 0x1Cu)
#define MDP_OUT_BG_COLOR(k)    (MDP_OUT_BASE(k) + 0x20u)
#define MDP_OUT_BG_ALPHA(k)    (MDP_OUT_BASE(k) + 0x24u)
#define MDP_OUT_UNDERFLOW_COLOR(k) (MDP_OUT_BASE(k) + 0x28u)
#define MDP_OUT_CSC_C(k, n)    (MDP_OUT_BASE(k) + 0x2Cu + 4u * (n))
#define MDP_OUT_CSC_OFF(k, n)  (MDP_OUT_BASE(k) + 0x40u + 4u * (n))
#define MDP_OUT_MON_CTRL(k)    (MDP_OUT_BASE(k) + 0x4Cu)
#define MDP_OUT_CRC_X(k)       (MDP_OUT_BASE(k) + 0x50u)
#define MDP_OUT_CRC_Y(k)       (MDP_OUT_BASE(k) + 0x54u)
#define MDP_OUT_CRC_EXPECT(k)  (MDP_OUT_BASE(k) + 0x58u)

/* OUT_CTRL */
#define MDP_OUT_CTRL_ENABLE       (1u << 0)
#define MDP_OUT_CTRL_INTERLACED   (1u << 1)
#define MDP_OUT_CTRL_HSYNC_POL    (1u << 2)
#define MDP_OUT_CTRL_VSYNC_POL    (1u << 3)
#define MDP_OUT_CTRL_DE_POL       (1u << 4)
#define MDP_OUT_CTRL_CSC_EN       (1u << 5)
#define MDP_OUT_CTRL_GAMMA_EN     (1u << 6)
#define MDP_OUT_CTRL_DITHER_SHIFT 8
#define MDP_DITHER_NONE           0u
#define MDP_DITHER_6              1u
#define MDP_DITHER_8              2u
#define MDP_DITHER_10             3u

/* MON_CTRL */
#define MDP_MON_CRC_EN            (1u << 0)
#define MDP_MON_CRC_CHECK_EN      (1u << 1)
#define MDP_MON_FREEZE_EN         (1u << 2)
#define MDP_MON_FREEZE_FRAMES_SHIFT 8

/* Layer bank l */
#define MDP_LAYER_BASE(l)         (0x200u + 0x80u * (l))
#define MDP_LAYER_CTRL(l)         (MDP_LAYER_BASE(l) + 0x00u)
#define MDP_LAYER_FORMAT(l)       (MDP_LAYER_BASE(l) + 0x04u)
#define MDP_LAYER_BASE0(l)        (MDP_LAYER_BASE(l) + 0x08u)
#define MDP_LAYER_BASE1(l)        (MDP_LAYER_BASE(l) + 0x0Cu)
#define MDP_LAYER_PITCH(l)        (MDP_LAYER_BASE(l) + 0x10u)
#define MDP_LAYER_CROP_POS(l)     (MDP_LAYER_BASE(l) + 0x14u)
#define MDP_LAYER_CROP_SIZE(l)    (MDP_LAYER_BASE(l) + 0x18u)
#define MDP_LAYER_WIN_POS(l)      (MDP_LAYER_BASE(l) + 0x1Cu)
#define MDP_LAYER_WIN_SIZE(l)     (MDP_LAYER_BASE(l) + 0x20u)
#define MDP_LAYER_SRC_KEY(l)      (MDP_LAYER_BASE(l) + 0x24u)
#define MDP_LAYER_DST_KEY(l)      (MDP_LAYER_BASE(l) + 0x28u)
#define MDP_LAYER_FILL_COLOR(l)   (MDP_LAYER_BASE(l) + 0x2Cu)
#define MDP_LAYER_RING(l, n)      (MDP_LAYER_BASE(l) + 0x30u + 4u * (n))
#define MDP_LAYER_THRESH(l, n)    (MDP_LAYER_BASE(l) + 0x38u + 4u * (n))
#define MDP_LAYER_FETCH_BUDGET(l) (MDP_LAYER_BASE(l) + 0x40u)
#define MDP_LAYER_HSTEP(l)        (MDP_LAYER_BASE(l) + 0x44u)
#define MDP_LAYER_VSTEP(l)        (MDP_LAYER_BASE(l) + 0x48u)
#define MDP_LAYER_HPHASE(l)       (MDP_LAYER_BASE(l) + 0x4Cu)
#define MDP_LAYER_VPHASE(l)       (MDP_LAYER_BASE(l) + 0x50u)
#define MDP_LAYER_CSC_C(l, n)     (MDP_LAYER_BASE(l) + 0x54u + 4u * (n))
#define MDP_LAYER_CSC_OFF(l, n)   (MDP_LAYER_BASE(l) + 0x68u + 4u * (n))
#define MDP_LAYER_RANGE_MAP(l)    (MDP_LAYER_BASE(l) + 0x74u)

/* LAYER_CTRL */
#define MDP_LAYER_CTRL_OWNER_SHIFT  0
#define MDP_LAYER_CTRL_ZORDER_SHIFT 2
#define MDP_LAYER_CTRL_FIELD_FETCH  (1u << 4)
#define MDP_LAYER_CTRL_ALPHA_SHIFT  5
#define MDP_LAYER_CTRL_PREMULT      (1u << 7)
#define MDP_LAYER_CTRL_SRC_KEY_EN   (1u << 8)
#define MDP_LAYER_CTRL_DST_KEY_EN   (1u << 9)
#define MDP_LAYER_CTRL_GALPHA_SHIFT 16
#define MDP_ALPHA_GLOBAL            0u
#define MDP_ALPHA_PIXEL             1u
#define MDP_ALPHA_COMBINED          2u

/* LAYER_FORMAT */
#define MDP_LAYER_FORMAT_CSC_EN        (1u << 8)
#define MDP_LAYER_FORMAT_CHROMA_INTERP (1u << 9)
#define MDP_LAYER_FORMAT_SCALE_EN      (1u << 10)
#define MDP_LAYER_FORMAT_ROTATION_SHIFT 12
#define MDP_LAYER_FORMAT_ROTATION_MASK  (0x3u << 12)

/* LAYER_FORMAT ROTATION codes, clockwise */
#define MDP_ROT_NONE 0u
#define MDP_ROT_90   1u
#define MDP_ROT_180  2u /* rejected */
#define MDP_ROT_270  3u

/* Pixel formats */
#define MDP_FMT_ARGB8888     0u
#define MDP_FMT_ABGR8888     1u
#define MDP_FMT_RGBA8888     2u
#define MDP_FMT_BGRA8888     3u
#define MDP_FMT_RGB888       4u
#define MDP_FMT_RGB565       5u
#define MDP_FMT_ARGB1555     6u
#define MDP_FMT_ARGB4444     7u
#define MDP_FMT_ARGB2101010  8u
#define MDP_FMT_INDEX8       9u
#define MDP_FMT_UYVY         10u
#define MDP_FMT_YUY2         11u
#define MDP_FMT_NV12         12u
#define MDP_FMT_NV21         13u
#define MDP_FMT_P010         14u

/* Ring and thresholds */
#define MDP_RING(base, size)          (((unsigned)(base) & 0x3Fu) | (((unsigned)(size) & 0x3Fu) << 8))
#define MDP_THRESH(low, high, urgent) (((unsigned)(low) & 0xFFu) | (((unsigned)(high) & 0xFFu) << 8) | \
                                       (((unsigned)(urgent) & 0xFFu) << 16))

/* Two 16-bit fields in one register */
#define MDP_PAIR(lo, hi)     (((unsigned)(lo) & 0xFFFFu) | (((unsigned)(hi) & 0xFFFFu) << 16))
#define MDP_OFFSETS(lo, hi)  (((unsigned)(lo) & 0x1FFFu) | (((unsigned)(hi) & 0x1FFFu) << 16))
#define MDP_COLOR(c0, c1, c2) ((((unsigned)(c0) & 0x3FFu) << 20) | (((unsigned)(c1) & 0x3FFu) << 10) | \
                               ((unsigned)(c2) & 0x3FFu))
#define MDP_KEY(c0, c1, c2)   ((((unsigned)(c0) & 0xFFu) << 16) | (((unsigned)(c1) & 0xFFu) << 8) | \
                               ((unsigned)(c2) & 0xFFu))

/* Write-back bank */
#define MDP_WB_BASE           0x400u
#define MDP_WB_CTRL           (MDP_WB_BASE + 0x00u)
#define MDP_WB_FORMAT         (MDP_WB_BASE + 0x04u)
#define MDP_WB_BASE0          (MDP_WB_BASE + 0x08u)
#define MDP_WB_BASE1          (MDP_WB_BASE + 0x0Cu)
#define MDP_WB_PITCH          (MDP_WB_BASE + 0x10u)
#define MDP_WB_OUT_SIZE       (MDP_WB_BASE + 0x14u)
#define MDP_WB_HSTEP          (MDP_WB_BASE + 0x18u)
#define MDP_WB_VSTEP          (MDP_WB_BASE + 0x1Cu)
#define MDP_WB_HPHASE         (MDP_WB_BASE + 0x20u)
#define MDP_WB_VPHASE         (MDP_WB_BASE + 0x24u)
#define MDP_WB_CSC_C(n)       (MDP_WB_BASE + 0x28u + 4u * (n))
#define MDP_WB_CSC_OFF(n)     (MDP_WB_BASE + 0x3Cu + 4u * (n))
#define MDP_WB_IDLE_CYCLES    (MDP_WB_BASE + 0x48u)
#define MDP_WB_START          (MDP_WB_BASE + 0x4Cu)

#define MDP_WB_CTRL_ENABLE       (1u << 0)
#define MDP_WB_CTRL_SOURCE_SHIFT 1
#define MDP_WB_CTRL_CSC_EN       (1u << 4)
#define MDP_WB_CTRL_SCALE_EN     (1u << 5)
#define MDP_WB_SRC_BLEND(k)      (k)
#define MDP_WB_SRC_LAYER(l)      (2u + (l))

/* Tables */
#define MDP_CLUT(l, i)           (0x1000u + 0x400u * (l) + 4u * (i))
#define MDP_SCOEF_BASE(s)        (0x2000u + 0x1000u * (s))
#define MDP_SCOEF_H(s, p, t)     (MDP_SCOEF_BASE(s) + 0x40u * (p) + 4u * (t))
#define MDP_SCOEF_V(s, p, t)     (MDP_SCOEF_BASE(s) + 0x40u * (p) + 0x20u + 4u * (t))
#define MDP_SCALER_V0            0u
#define MDP_SCALER_V1            1u
#define MDP_SCALER_WB            2u
#define MDP_GAMMA(k, c, i)       (0x8000u + 0x4000u * (k) + 0x1000u * (c) + 4u * (i))

/* Sizes */
#define MDP_NUM_OUTPUTS          2u
#define MDP_NUM_LAYERS           4u
#define MDP_PBUF_SEGMENTS        48u
#define MDP_CHECK_LATENCY        256u
#define MDP_TABLE_COPY_MAX       1024u

#endif
