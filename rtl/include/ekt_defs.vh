// Elkford-TPC shared constants and field layouts
`ifndef EKT_DEFS_VH
`define EKT_DEFS_VH

// Code and field
`define EKT_N 128
`define EKT_GF_W 7
`define EKT_NPAT 16
`define EKT_NLEAST 5
`define EKT_NCOMP 3
`define EKT_POS_W 7
`define EKT_PAT_W 4
`define EKT_SMAX 48
`define EKT_SHORT_W 6

// Component code field
`define EKT_CODE_W 2
`define EKT_CODE_T3 2'd0
`define EKT_CODE_T2 2'd1
`define EKT_CODE_T1 2'd2
`define EKT_CODE_3D 2'd3

// Three-dimensional code: X and Y lines of 32 over GF(2^5), Z lines of 16
// over GF(2^4), every component with t = 1
`define EKT_N3 32
`define EKT_NZ 16
`define EKT_GF3_W 5
`define EKT_GFZ_W 4
`define EKT_SMAX3 12
`define EKT_LIMIT3_MAX 5

// Component of a band. A square band's component equals its code.
`define EKT_COMP_W 3
`define EKT_COMP_T3 3'd0
`define EKT_COMP_T2 3'd1
`define EKT_COMP_T1 3'd2
`define EKT_COMP_X 3'd3
`define EKT_COMP_Z 3'd4

// Pass of a band: rows and 3D X lines, columns and 3D Y lines, 3D Z lines
`define EKT_PASS_W 2
`define EKT_PASS_ROW 2'd0
`define EKT_PASS_COL 2'd1
`define EKT_PASS_Z 2'd2

// Profiles and half-iterations
`define EKT_NPROF 8
`define EKT_PROF_W 3
`define EKT_NHALF 16
`define EKT_HALF_W 5
`define EKT_LIMIT_W 3
`define EKT_ALPHA_W 5
`define EKT_ALPHA_MAX 16

// Effective coefficient A, in 1/128 units, that scales W into V
`define EKT_COEF_W 8
`define EKT_COEF_SHIFT 7
`define EKT_COEF_MAX 255

// Engine number, wide enough for the four engines the block allows
`define EKT_ENG_W 2

// Slot owner states
`define EKT_NSLOT 3
`define EKT_SLOT_IDX_W 2
`define EKT_SLOT_W 3
`define EKT_SLOT_FREE 3'd0
`define EKT_SLOT_LOADING 3'd1
`define EKT_SLOT_READY 3'd2
`define EKT_SLOT_DECODING 3'd3
`define EKT_SLOT_DONE 3'd4
`define EKT_SLOT_DRAINING 3'd5

// Frame sequence number, compared modulo 2^EKT_SEQ_W
`define EKT_SEQ_W 8

// Frame status on the output TUSER of the TLAST beat
`define EKT_ST_W 32
`define EKT_ST_HALF_LSB 0
`define EKT_ST_CORR_LSB 5
`define EKT_ST_CORR_W 15
`define EKT_ST_FAIL_BIT 20
`define EKT_ST_LENERR_BIT 21
`define EKT_ST_PROF_LSB 22

// Stream widths of a build with tile size m. The wide streams of m = 16
// carry 25 Gb/s of information. The narrow values stay for the units that
// have not moved to the per-m widths.
`define EKT_IN_SAMPLES_M(m) (((m) == 16) ? 128 : 32)
`define EKT_OUT_W_M(m) (((m) == 16) ? 64 : 32)
`define EKT_SOFT_POS_M(m) (((m) == 16) ? 64 : 32)
`define EKT_ENC_IN_W_M(m) (((m) == 16) ? 64 : 32)
`define EKT_ENC_OUT_W_M(m) (((m) == 16) ? 128 : 32)
`define EKT_IN_SAMPLES 32
`define EKT_OUT_W 32

// Soft output stream: 32 positions a beat, one byte each
`define EKT_SOFT_POS 32
`define EKT_SOFT_BYTE_W 8
`define EKT_SOFT_W 256
`define EKT_SB_MAG_LSB 0
`define EKT_SB_MAG_W 6
`define EKT_SB_SIGN_BIT 6
`define EKT_SB_D_BIT 7

// Frame store read latency, flops and macros alike
`define EKT_RAM_RD_LAT 2

// APB register map
`define EKT_APB_ADDR_W 12
`define EKT_REG_ID 12'h000
`define EKT_REG_CONFIG 12'h004
`define EKT_REG_ENGINE_EN 12'h008
`define EKT_REG_COMMIT 12'h00C
`define EKT_REG_IRQ_STATUS 12'h010
`define EKT_REG_IRQ_ENABLE 12'h014
`define EKT_REG_STATUS 12'h018
`define EKT_REG_COUNT_CLEAR 12'h01C
`define EKT_REG_FRAMES 12'h020
`define EKT_REG_FAILURES 12'h024
`define EKT_REG_LENERRS 12'h028
`define EKT_REG_SKIP_ROWS 12'h02C
`define EKT_REG_SKIP_COLS 12'h030
`define EKT_REG_SKIP_Z 12'h034
`define EKT_REG_HIST_BASE 12'h040
`define EKT_REG_PROF_BASE 12'h100
`define EKT_REG_PROF_STRIDE 12'h040
`define EKT_PROF_CTRL 12'h000
`define EKT_PROF_SHORTEN 12'h004
`define EKT_PROF_ALPHA0 12'h008
`define EKT_PROF_BETA0 12'h018
`define EKT_ID_VALUE 32'h454B_5401

// Interrupt causes
`define EKT_IRQ_W 3
`define EKT_IRQ_FRAME 0
`define EKT_IRQ_FAIL 1
`define EKT_IRQ_LENERR 2

`endif
