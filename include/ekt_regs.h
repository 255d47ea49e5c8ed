/* Elkford-TPC decoder register map (APB4, 32-bit registers, byte addresses) */
#ifndef EKT_REGS_H
#define EKT_REGS_H

/* Global registers */
#define EKT_REG_ID                 0x000u
#define EKT_REG_CONFIG             0x004u
#define EKT_REG_ENGINE_EN          0x008u
#define EKT_REG_COMMIT             0x00Cu
#define EKT_REG_IRQ_STATUS         0x010u
#define EKT_REG_IRQ_ENABLE         0x014u
#define EKT_REG_STATUS             0x018u
#define EKT_REG_COUNT_CLEAR        0x01Cu
#define EKT_REG_FRAMES             0x020u
#define EKT_REG_FAILURES           0x024u
#define EKT_REG_LENERRS            0x028u
#define EKT_REG_SKIP_ROWS          0x02Cu
#define EKT_REG_SKIP_COLS          0x030u
#define EKT_REG_SKIP_Z             0x034u
#define EKT_REG_HIST(n)            (0x040u + 4u * (unsigned)(n))
#define EKT_REG_HIST_COUNT         16u

/* Profile registers, p = 0 to 7 */
#define EKT_PROF_COUNT             8u
#define EKT_PROF_BASE(p)           (0x100u + 0x40u * (unsigned)(p))
#define EKT_REG_PROF_CTRL(p)       (EKT_PROF_BASE(p) + 0x00u)
#define EKT_REG_PROF_SHORT(p)      (EKT_PROF_BASE(p) + 0x04u)
#define EKT_REG_PROF_ALPHA(p, i)   (EKT_PROF_BASE(p) + 0x08u + 4u * (unsigned)(i))
#define EKT_REG_PROF_BETA(p, i)    (EKT_PROF_BASE(p) + 0x18u + 4u * (unsigned)(i))

/* Reset values */
#define EKT_REG_ID_VALUE           0x454B5401u
#define EKT_REG_IRQ_ENABLE_RESET   0x0u
#define EKT_REG_PROF_SHORT_RESET   0x0u

/* CONFIG. The tile size is MPAR_HIGH * 16 + MPAR, so MPAR = 16 reads as 0 with
   MPAR_HIGH set. */
#define EKT_CONFIG_NENG_LSB        0
#define EKT_CONFIG_NENG_W          4
#define EKT_CONFIG_MPAR_LSB        4
#define EKT_CONFIG_MPAR_W          4
#define EKT_CONFIG_LLR_WIDTH_LSB   8
#define EKT_CONFIG_LLR_WIDTH_W     4
#define EKT_CONFIG_MPAR_HIGH_LSB   12
#define EKT_CONFIG_MPAR_HIGH_W     1

/* ENGINE_EN: bits NENG-1:0, reset all ones */
#define EKT_ENGINE_EN_LSB          0

/* COMMIT: one bit per profile */
#define EKT_COMMIT_PROF(p)         (1u << (unsigned)(p))

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define EKT_IRQ_FRAME              (1u << 0)
#define EKT_IRQ_FAIL               (1u << 1)
#define EKT_IRQ_LENERR             (1u << 2)

/* STATUS */
#define EKT_STATUS_ENGINE_BUSY_LSB 0
#define EKT_STATUS_INGRESS_BUSY    (1u << 8)
#define EKT_STATUS_EGRESS_BUSY     (1u << 9)

/* COUNT_CLEAR */
#define EKT_COUNT_CLEAR_ALL        (1u << 0)

/* PROF[p].CTRL */
#define EKT_PROF_CTRL_CODE_LSB     0
#define EKT_PROF_CTRL_CODE_W       2
#define EKT_PROF_CTRL_LIMIT_LSB    8
#define EKT_PROF_CTRL_LIMIT_W      3
#define EKT_PROF_CTRL_ET_LSB       16
#define EKT_PROF_CTRL_ET_W         1
#define EKT_PROF_CTRL_EXPORT_LSB   17
#define EKT_PROF_CTRL_EXPORT_W     1
#define EKT_PROF_CTRL_ADAPT_LSB    18
#define EKT_PROF_CTRL_ADAPT_W      1
#define EKT_PROF_CTRL_THR_LSB      24
#define EKT_PROF_CTRL_THR_W        6
#define EKT_PROF_CODE_128_106      0u
#define EKT_PROF_CODE_128_113      1u
#define EKT_PROF_CODE_128_120      2u
#define EKT_PROF_CODE_3D           3u
#define EKT_PROF_CTRL_LIMIT_RESET  3u
#define EKT_PROF_CTRL_ET_RESET     1u
#define EKT_PROF_CTRL_EXPORT_RESET 0u
#define EKT_PROF_CTRL_ADAPT_RESET  0u
/* THR resets to VMAX = 2^Q - 1 (31 at Q = 5) */
#define EKT_PROF_CTRL_RESET(q)     ((3u << 8) | (1u << 16) | (((1u << (q)) - 1u) << 24))

/* PROF[p].SHORT */
#define EKT_PROF_SHORT_SROW_LSB    0
#define EKT_PROF_SHORT_SROW_W      6
#define EKT_PROF_SHORT_SCOL_LSB    16
#define EKT_PROF_SHORT_SCOL_W      6
#define EKT_PROF_SHORT_MAX         48u

/* A 3D profile: SROW is s_y and SCOL is s_x, both at most 12, and L is 1 to 5.
   Write SHORT before CTRL when a profile becomes 3D, because each write is
   checked against the other register's staged value. */
#define EKT_PROF_3D_SHORT_MAX      12u
#define EKT_PROF_3D_LIMIT_MAX      5u

/* PROF[p].ALPHA(i) holds alpha[4i+1..4i+4], PROF[p].BETA(i) beta[4i+1..4i+4] */
#define EKT_PROF_TABLE_LSB(j)      (8 * (j))
#define EKT_PROF_ALPHA_W           5
#define EKT_PROF_ALPHA_MAX         16u
#define EKT_PROF_BETA_W            7
#define EKT_PROF_ALPHA_RESET(i)    ((i) == 0 ? 0x08060400u : (i) == 1 ? 0x0E0D0C0Au : 0x0F0F0F0Fu)
/* Beta resets to 3, 5, 7, 9, 11, 13, 14, 15, 15, ... scaled by 2^(Q-4) */
#define EKT_PROF_BETA_RESET(i, q)  (((i) == 0 ? 0x09070503u : (i) == 1 ? 0x0F0E0D0Bu : 0x0F0F0F0Fu) << ((q) - 4))

/* Output TUSER status on the TLAST beat */
#define EKT_FRAME_ST_HALF_LSB        0
#define EKT_FRAME_ST_HALF_W          5
#define EKT_FRAME_ST_CORR_LSB        5
#define EKT_FRAME_ST_CORR_W          15
#define EKT_FRAME_ST_FAIL            (1u << 20)
#define EKT_FRAME_ST_LENERR          (1u << 21)
#define EKT_FRAME_ST_PROF_LSB        22
#define EKT_FRAME_ST_PROF_W          3

/* Soft output byte, position n of a beat in TDATA bits 8n+7:8n */
#define EKT_SOFT_BEAT_POSITIONS      32u
#define EKT_SOFT_BEAT_POSITIONS_M16  64u
#define EKT_SOFT_BYTE_W              8
#define EKT_SOFT_MAG_LSB             0
#define EKT_SOFT_MAG_W               6
#define EKT_SOFT_SIGN_LSB            6
#define EKT_SOFT_SIGN_W              1
#define EKT_SOFT_D_LSB               7
#define EKT_SOFT_D_W                 1

#endif
