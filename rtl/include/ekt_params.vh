// Widths derived from MPAR and LLR_WIDTH; included inside a module body
/* verilator lint_off UNUSEDPARAM */
// Each module takes only the widths it needs from this common set.
localparam integer Q = LLR_WIDTH;
localparam integer RMAX = (1 << (Q - 1)) - 1;
localparam integer VMAX = (1 << Q) - 1;
localparam integer R_W = Q;
localparam integer V_W = Q + 1;
localparam integer RP_W = Q + 1;
localparam integer MAG_W = Q;
localparam integer MET_W = Q + 3;
localparam integer W_W = Q + 5;
localparam integer BETA_W = Q + 1;
localparam integer THR_W = Q;
localparam integer SAMPLE_W = 2 * Q + 2;
localparam integer SMP_R_LSB = 0;
localparam integer SMP_V_LSB = Q;
localparam integer SMP_D_BIT = 2 * Q + 1;
localparam integer TILES = 128 / MPAR;
localparam integer NWORDS = TILES * TILES;
localparam integer ADDR_W = $clog2(NWORDS);
localparam integer TILE_W = $clog2(TILES);
localparam integer WORD_W = MPAR * MPAR * SAMPLE_W;

// Band schedule. A lane tries PPC test patterns a cycle, two only at m = 16.
// Bands start every BAND_CYCLES, and the stage offsets are sized for the
// longest band, BAND_READS reads (a Z band's 16 at m = 16).
localparam integer PPC = (MPAR == 16) ? 2 : 1;
localparam integer BAND_CYCLES = (TILES > `EKT_NPAT / PPC) ? TILES : `EKT_NPAT / PPC;
localparam integer BAND_READS = (TILES > 16) ? TILES : 16;
localparam integer READ_W = $clog2(BAND_READS);
// A band of at most TILES reads is replayed to the lanes RCV_LATE cycles
// late, so that its last receive word falls where the longest band's does
// and the lane's receive runs straight into process. Only m = 16 has a
// longest band (a Z band) above TILES reads.
localparam integer RCV_LATE = BAND_READS - TILES;

// Skipped words of one band, up to m, as the engine reports them
localparam integer SKIP_INC_W = (MPAR == 16) ? 5 : 4;

// Stream widths
localparam integer IN_SAMPLES = `EKT_IN_SAMPLES_M(MPAR);
localparam integer IN_DATA_W = IN_SAMPLES * Q;
localparam integer OUT_W = `EKT_OUT_W_M(MPAR);
localparam integer SOFT_POS = `EKT_SOFT_POS_M(MPAR);
localparam integer SOFT_W = SOFT_POS * `EKT_SOFT_BYTE_W;
localparam integer ENC_IN_W = `EKT_ENC_IN_W_M(MPAR);
localparam integer ENC_OUT_W = `EKT_ENC_OUT_W_M(MPAR);

// Three-dimensional code: tile words across a plane, band index up to the
// 1,024/m Z bands of a pass, and the bands of each pass
localparam integer TILES3 = `EKT_N3 / MPAR;
localparam integer TILE3_W = $clog2(TILES3);
localparam integer BAND_W = $clog2(1024 / MPAR);
localparam integer BANDS_XY = 512 / MPAR;
localparam integer BANDS_Z = 1024 / MPAR;

// Adaptive coefficient statistics: S_R of a frame, and per half-iteration
// the |W| sum S_C, the beta position count N_B and the estimate E
localparam integer SR_W = Q + 13;
localparam integer NB_W = 15;
localparam integer SC_W = W_W + 13;
localparam integer EST_W = SC_W + 1;
localparam integer NUM_W = SR_W + `EKT_COEF_W;
localparam integer LANE_SUM_W = W_W - 1 + $clog2(MPAR);
localparam integer LANE_CNT_W = $clog2(MPAR + 1);

// Profile vector
localparam integer PF_CODE_LSB = 0;
localparam integer PF_SROW_LSB = 2;
localparam integer PF_SCOL_LSB = 8;
localparam integer PF_LIMIT_LSB = 14;
localparam integer PF_ET_BIT = 17;
localparam integer PF_THR_LSB = 18;
localparam integer PF_ALPHA_LSB = PF_THR_LSB + THR_W;
localparam integer PF_BETA_LSB = PF_ALPHA_LSB + `EKT_NHALF * `EKT_ALPHA_W;
localparam integer PF_EXPORT_BIT = PF_BETA_LSB + `EKT_NHALF * BETA_W;
localparam integer PF_ADAPT_BIT = PF_EXPORT_BIT + 1;
localparam integer PROFILE_W = PF_ADAPT_BIT + 1;

// Slot descriptor
localparam integer DS_PROFILE_LSB = 0;
localparam integer DS_PIDX_LSB = PROFILE_W;
localparam integer DS_SEQ_LSB = DS_PIDX_LSB + `EKT_PROF_W;
localparam integer DS_LENERR_BIT = DS_SEQ_LSB + `EKT_SEQ_W;
localparam integer DS_HALF_LSB = DS_LENERR_BIT + 1;
localparam integer DS_FAIL_BIT = DS_HALF_LSB + `EKT_HALF_W;
localparam integer DS_SR_LSB = DS_FAIL_BIT + 1;
localparam integer DESC_W = DS_SR_LSB + SR_W;

// Band information handed to a lane with its first receive word
localparam integer BI_S1_LSB = 0;
localparam integer BI_S3_LSB = 7;
localparam integer BI_S5_LSB = 14;
localparam integer BI_PAR_BIT = 21;
localparam integer BI_COMP_LSB = 22;
localparam integer BI_SHORT_LSB = BI_COMP_LSB + `EKT_COMP_W;
localparam integer BI_COEF_LSB = BI_SHORT_LSB + `EKT_SHORT_W;
localparam integer BI_ADAPT_BIT = BI_COEF_LSB + `EKT_COEF_W;
localparam integer BI_BETA_LSB = BI_ADAPT_BIT + 1;
localparam integer BAND_INFO_W = BI_BETA_LSB + BETA_W;

// Word check, last input word to result, owned by ekt_word_check
localparam integer WCHK_LAT = 3;

// Algebraic pipeline, start to first result, owned by ekt_algebraic. A pair
// of patterns is issued from registers, a cycle after the start.
localparam integer ALG_LAT = (PPC == 2) ? 5 : 4;

// Select, last candidate to the handoff to emit, owned by ekt_select
localparam integer SEL_LAT = 3;

// Lane schedule, owned by the lane units. The five least are final 3 cycles
// after the longest band's last receive word, and the patterns take 16/PPC
// cycles.
localparam integer LANE_EMIT_OFS = BAND_READS + 3 + ALG_LAT + `EKT_NPAT / PPC - 1 + SEL_LAT;
localparam integer LANE_EMIT_LAT = (MPAR == 16) ? 4 : 5;
// Entries of a lane's per-band holds. Two bands sit between their last read
// and their start in algebraic once a band is shorter than the longest.
localparam integer LANE_HOLD = (BAND_READS > BAND_CYCLES) ? 2 : 1;
/* verilator lint_on UNUSEDPARAM */
