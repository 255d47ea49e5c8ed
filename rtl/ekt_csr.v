`include "ekt_defs.vh"

// APB4 register block: profiles with staging and active copies, engine mask,
// counters, histogram and interrupt. The address, write data and strobes are
// decoded in the setup phase and registered. The access phase applies the
// prepared write, or selects the read value with the registered decode, so a
// read returns the register as it stands in its access cycle.
module ekt_csr #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pready,
    s_apb_prdata,
    s_apb_pslverr,
    profiles,
    engine_en,
    frame_event,
    frame_half,
    frame_fail,
    frame_lenerr,
    skip_row_inc,
    skip_col_inc,
    skip_z_inc,
    engine_busy,
    ingress_busy,
    egress_busy,
    irq
);

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;

  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [`EKT_APB_ADDR_W-1:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  output wire s_apb_pready;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pslverr;

  output wire [`EKT_NPROF*PROFILE_W-1:0] profiles;
  output wire [NENG-1:0] engine_en;

  input wire frame_event;
  input wire [`EKT_HALF_W-1:0] frame_half;
  input wire frame_fail;
  input wire frame_lenerr;

  // Skipped words of one engine in a cycle, up to the 16 lanes of m = 16

  input wire [SKIP_INC_W*NENG-1:0] skip_row_inc;
  input wire [SKIP_INC_W*NENG-1:0] skip_col_inc;
  input wire [SKIP_INC_W*NENG-1:0] skip_z_inc;

  input wire [NENG-1:0] engine_busy;
  input wire ingress_busy;
  input wire egress_busy;

  output wire irq;

  localparam integer NPROF = `EKT_NPROF;
  localparam integer NHIST = `EKT_NHALF;
  localparam integer ALPHA_W = `EKT_ALPHA_W;
  localparam integer SKIP_SUM_W = 7;
  localparam integer COUNT_W = 32;
  localparam [`EKT_SHORT_W-1:0] SMAX3 = `EKT_SMAX3;
  localparam [`EKT_LIMIT_W-1:0] LIMIT3_FIELD_MAX = `EKT_LIMIT3_MAX - 1;

  // Register index of the setup-phase decode
  localparam [4:0] RI_NONE = 5'd0;
  localparam [4:0] RI_ID = 5'd1;
  localparam [4:0] RI_CONFIG = 5'd2;
  localparam [4:0] RI_ENGINE_EN = 5'd3;
  localparam [4:0] RI_COMMIT = 5'd4;
  localparam [4:0] RI_IRQ_STATUS = 5'd5;
  localparam [4:0] RI_IRQ_ENABLE = 5'd6;
  localparam [4:0] RI_STATUS = 5'd7;
  localparam [4:0] RI_COUNT_CLEAR = 5'd8;
  localparam [4:0] RI_FRAMES = 5'd9;
  localparam [4:0] RI_FAILURES = 5'd10;
  localparam [4:0] RI_LENERRS = 5'd11;
  localparam [4:0] RI_SKIP_ROWS = 5'd12;
  localparam [4:0] RI_SKIP_COLS = 5'd13;
  localparam [4:0] RI_HIST = 5'd14;
  localparam [4:0] RI_PROF_CTRL = 5'd15;
  localparam [4:0] RI_PROF_SHORT = 5'd16;
  localparam [4:0] RI_PROF_ALPHA = 5'd17;
  localparam [4:0] RI_PROF_BETA = 5'd18;
  localparam [4:0] RI_SKIP_Z = 5'd19;

  // Address fields of the profile and histogram windows
  localparam [11:0] HIST_BASE = `EKT_REG_HIST_BASE;
  localparam [11:0] PROF_CTRL = `EKT_PROF_CTRL;
  localparam [11:0] PROF_SHORTEN = `EKT_PROF_SHORTEN;
  localparam [11:0] PROF_ALPHA0 = `EKT_PROF_ALPHA0;
  localparam [11:0] PROF_BETA0 = `EKT_PROF_BETA0;
  localparam [11:0] PROF_BASE = `EKT_REG_PROF_BASE;
  localparam [2:0] PROF_PAGE = PROF_BASE[8:6];
  localparam [5:0] HIST_PAGE = HIST_BASE[11:6];
  localparam [3:0] SUB_CTRL = PROF_CTRL[5:2];
  localparam [3:0] SUB_SHORT = PROF_SHORTEN[5:2];
  localparam [3:0] SUB_ALPHA = PROF_ALPHA0[5:2];
  localparam [3:0] SUB_BETA = PROF_BETA0[5:2];
  localparam [3:0] SUB_END = SUB_BETA + 4'd4;

  // Reset tables
  localparam [`EKT_NHALF*ALPHA_W-1:0] ALPHA_RESET = {
    5'd15,
    5'd15,
    5'd15,
    5'd15,
    5'd15,
    5'd15,
    5'd15,
    5'd15,
    5'd14,
    5'd13,
    5'd12,
    5'd10,
    5'd8,
    5'd6,
    5'd4,
    5'd0
  };
  localparam [`EKT_NHALF*8-1:0] BETA_BASE = {
    8'd15,
    8'd15,
    8'd15,
    8'd15,
    8'd15,
    8'd15,
    8'd15,
    8'd15,
    8'd15,
    8'd14,
    8'd13,
    8'd11,
    8'd9,
    8'd7,
    8'd5,
    8'd3
  };
  localparam integer BETA_SHIFT = Q - 4;
  localparam integer VMAX_VALUE = VMAX;
  localparam integer BETA_LIMIT = (1 << BETA_W) - 1;

  function [PROFILE_W-1:0] reset_profile;
    input integer beta_shift;
    integer h;
    reg [BETA_W-1:0] beta_value;
    begin
      reset_profile = {PROFILE_W{1'b0}};
      reset_profile[PF_CODE_LSB+:`EKT_CODE_W] = `EKT_CODE_T3;
      reset_profile[PF_LIMIT_LSB+:`EKT_LIMIT_W] = 3'd3;
      reset_profile[PF_ET_BIT] = 1'b1;
      reset_profile[PF_EXPORT_BIT] = 1'b0;
      reset_profile[PF_ADAPT_BIT] = 1'b0;
      reset_profile[PF_THR_LSB+:THR_W] = VMAX_VALUE[THR_W-1:0];
      for (h = 0; h < `EKT_NHALF; h = h + 1) begin
        beta_value = BETA_BASE[h*8+:BETA_W] << beta_shift;
        reset_profile[PF_ALPHA_LSB+h*ALPHA_W+:ALPHA_W] = ALPHA_RESET[h*ALPHA_W+:ALPHA_W];
        reset_profile[PF_BETA_LSB+h*BETA_W+:BETA_W] = beta_value;
      end
    end
  endfunction

  localparam [PROFILE_W-1:0] PROFILE_RESET = reset_profile(BETA_SHIFT);

  // State
  reg [PROFILE_W-1:0] staging_reg[0:NPROF-1];
  reg [PROFILE_W-1:0] active_reg[0:NPROF-1];
  reg [NENG-1:0] engine_en_reg;
  reg [`EKT_IRQ_W-1:0] irq_status_reg;
  reg [`EKT_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [COUNT_W-1:0] frames_reg;
  reg [COUNT_W-1:0] failures_reg;
  reg [COUNT_W-1:0] lenerrs_reg;
  reg [COUNT_W-1:0] skip_rows_reg;
  reg [COUNT_W-1:0] skip_cols_reg;
  reg [COUNT_W-1:0] skip_z_reg;
  reg [COUNT_W-1:0] hist_reg[0:NHIST-1];
  reg [SKIP_SUM_W-1:0] skip_row_sum_reg;
  reg [SKIP_SUM_W-1:0] skip_col_sum_reg;
  reg [SKIP_SUM_W-1:0] skip_z_sum_reg;

  // Setup-phase decode
  reg setup_valid_reg;
  reg setup_read_reg;
  reg setup_error_reg;
  reg [4:0] setup_index_reg;
  reg [2:0] setup_prof_reg;
  reg [1:0] setup_group_reg;
  reg [3:0] setup_hist_reg;

  wire setup_phase = s_apb_psel && (!s_apb_penable || !rst_n);
  wire access_done = s_apb_psel && s_apb_penable && rst_n && setup_valid_reg;
  wire write_done = access_done && s_apb_pwrite && !setup_error_reg;

  reg [4:0] decode_index;
  reg [2:0] decode_prof;
  reg [3:0] decode_sub;
  reg [1:0] decode_group;
  reg decode_ro;
  reg decode_value_ok;
  reg [31:0] read_value;
  reg [PROFILE_W-1:0] read_staging;

  // Address decode
  always @(*) begin
    decode_index = RI_NONE;
    decode_ro = 1'b0;
    decode_prof = s_apb_paddr[8:6] - PROF_PAGE;
    decode_sub = s_apb_paddr[5:2];
    decode_group = decode_sub[1:0] - SUB_ALPHA[1:0];
    case ({
      s_apb_paddr[11:2], 2'b00
    })
      `EKT_REG_ID: decode_index = RI_ID;
      `EKT_REG_CONFIG: decode_index = RI_CONFIG;
      `EKT_REG_ENGINE_EN: decode_index = RI_ENGINE_EN;
      `EKT_REG_COMMIT: decode_index = RI_COMMIT;
      `EKT_REG_IRQ_STATUS: decode_index = RI_IRQ_STATUS;
      `EKT_REG_IRQ_ENABLE: decode_index = RI_IRQ_ENABLE;
      `EKT_REG_STATUS: decode_index = RI_STATUS;
      `EKT_REG_COUNT_CLEAR: decode_index = RI_COUNT_CLEAR;
      `EKT_REG_FRAMES: decode_index = RI_FRAMES;
      `EKT_REG_FAILURES: decode_index = RI_FAILURES;
      `EKT_REG_LENERRS: decode_index = RI_LENERRS;
      `EKT_REG_SKIP_ROWS: decode_index = RI_SKIP_ROWS;
      `EKT_REG_SKIP_COLS: decode_index = RI_SKIP_COLS;
      `EKT_REG_SKIP_Z: decode_index = RI_SKIP_Z;
      default: begin
        if (s_apb_paddr[11:6] == HIST_PAGE) begin
          decode_index = RI_HIST;
        end else if (s_apb_paddr >= `EKT_REG_PROF_BASE &&
                     s_apb_paddr < `EKT_REG_PROF_BASE + `EKT_NPROF * `EKT_REG_PROF_STRIDE) begin
          if (decode_sub == SUB_CTRL) begin
            decode_index = RI_PROF_CTRL;
          end else if (decode_sub == SUB_SHORT) begin
            decode_index = RI_PROF_SHORT;
          end else if (decode_sub >= SUB_ALPHA && decode_sub < SUB_BETA) begin
            decode_index = RI_PROF_ALPHA;
          end else if (decode_sub >= SUB_BETA && decode_sub < SUB_END) begin
            decode_index = RI_PROF_BETA;
          end
        end
      end
    endcase
    case (decode_index)
      RI_ID, RI_CONFIG, RI_STATUS, RI_FRAMES, RI_FAILURES, RI_LENERRS, RI_SKIP_ROWS, RI_SKIP_COLS,
      RI_SKIP_Z, RI_HIST:
      decode_ro = 1'b1;
      default: decode_ro = 1'b0;
    endcase
  end

  // Staged values that the 3D cross-checks read
  reg [NPROF-1:0] staged_cube;
  reg [NPROF-1:0] staged_short_fits;
  integer check_prof;
  always @(*) begin
    for (check_prof = 0; check_prof < NPROF; check_prof = check_prof + 1) begin
      staged_cube[check_prof] = staging_reg[check_prof][PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D;
      staged_short_fits[check_prof] =
          staging_reg[check_prof][PF_SROW_LSB+:`EKT_SHORT_W] <= SMAX3 &&
          staging_reg[check_prof][PF_SCOL_LSB+:`EKT_SHORT_W] <= SMAX3;
    end
  end

  // Profile value range checks. A 3D profile is checked against the staged
  // copy of the other register, so software that turns a square profile with
  // long shortening into a 3D one must write SHORT before CTRL.
  always @(*) begin : value_check
    integer field;
    decode_value_ok = 1'b1;
    case (decode_index)
      RI_PROF_CTRL: begin
        if (s_apb_pwdata[1:0] == `EKT_CODE_3D &&
            (s_apb_pwdata[10:8] > LIMIT3_FIELD_MAX || !staged_short_fits[decode_prof])) begin
          decode_value_ok = 1'b0;
        end
        if ({26'd0, s_apb_pwdata[29:24]} > VMAX_VALUE) begin
          decode_value_ok = 1'b0;
        end
      end
      RI_PROF_SHORT: begin
        if (s_apb_pwdata[5:0] > `EKT_SMAX || s_apb_pwdata[21:16] > `EKT_SMAX) begin
          decode_value_ok = 1'b0;
        end
        if (staged_cube[decode_prof] &&
            (s_apb_pwdata[5:0] > SMAX3 || s_apb_pwdata[21:16] > SMAX3)) begin
          decode_value_ok = 1'b0;
        end
      end
      RI_PROF_ALPHA: begin
        for (field = 0; field < 4; field = field + 1) begin
          if (s_apb_pwdata[field*8+:ALPHA_W] > `EKT_ALPHA_MAX) begin
            decode_value_ok = 1'b0;
          end
        end
      end
      RI_PROF_BETA: begin
        for (field = 0; field < 4; field = field + 1) begin
          if ({25'd0, s_apb_pwdata[field*8+:7]} > BETA_LIMIT) begin
            decode_value_ok = 1'b0;
          end
        end
      end
      default: decode_value_ok = 1'b1;
    endcase
  end

  // Read value
  always @(*) begin : read_mux
    integer field;
    read_staging = staging_reg[setup_prof_reg];
    read_value   = 32'd0;
    case (setup_index_reg)
      RI_ID: read_value = `EKT_ID_VALUE;
      RI_CONFIG: begin
        // The high bit of MPAR sits above LLR_WIDTH, so 2, 4 and 8 read as
        // they always have and 16 reads as zero in bits 7:4.
        read_value[3:0]  = NENG[3:0];
        read_value[7:4]  = MPAR[3:0];
        read_value[11:8] = LLR_WIDTH[3:0];
        read_value[12]   = MPAR[4];
      end
      RI_ENGINE_EN: read_value[NENG-1:0] = engine_en_reg;
      RI_IRQ_STATUS: read_value[`EKT_IRQ_W-1:0] = irq_status_reg;
      RI_IRQ_ENABLE: read_value[`EKT_IRQ_W-1:0] = irq_enable_reg;
      RI_STATUS: begin
        read_value[NENG-1:0] = engine_busy;
        read_value[8] = ingress_busy;
        read_value[9] = egress_busy;
      end
      RI_FRAMES: read_value = frames_reg;
      RI_FAILURES: read_value = failures_reg;
      RI_LENERRS: read_value = lenerrs_reg;
      RI_SKIP_ROWS: read_value = skip_rows_reg;
      RI_SKIP_COLS: read_value = skip_cols_reg;
      RI_SKIP_Z: read_value = skip_z_reg;
      RI_HIST: read_value = hist_reg[setup_hist_reg];
      RI_PROF_CTRL: begin
        read_value[1:0] = read_staging[PF_CODE_LSB+:`EKT_CODE_W];
        read_value[10:8] = read_staging[PF_LIMIT_LSB+:`EKT_LIMIT_W];
        read_value[16] = read_staging[PF_ET_BIT];
        read_value[17] = read_staging[PF_EXPORT_BIT];
        read_value[18] = read_staging[PF_ADAPT_BIT];
        read_value[24+:THR_W] = read_staging[PF_THR_LSB+:THR_W];
      end
      RI_PROF_SHORT: begin
        read_value[5:0]   = read_staging[PF_SROW_LSB+:`EKT_SHORT_W];
        read_value[21:16] = read_staging[PF_SCOL_LSB+:`EKT_SHORT_W];
      end
      RI_PROF_ALPHA: begin
        for (field = 0; field < 4; field = field + 1) begin
          read_value[field*8+:ALPHA_W] =
              read_staging[PF_ALPHA_LSB+(setup_group_reg*4+field)*ALPHA_W+:ALPHA_W];
        end
      end
      RI_PROF_BETA: begin
        for (field = 0; field < 4; field = field + 1) begin
          read_value[field*8+:BETA_W] =
              read_staging[PF_BETA_LSB+(setup_group_reg*4+field)*BETA_W+:BETA_W];
        end
      end
      default: read_value = 32'd0;
    endcase
  end

  // Setup-phase registers. The setup decode also runs while rst_n is low, so
  // a transfer that is in its setup or access phase in the last reset cycle
  // completes normally in the first cycle after reset.
  always @(posedge clk) begin
    setup_valid_reg <= setup_phase;
    setup_read_reg  <= setup_phase && !s_apb_pwrite;
    if (setup_phase) begin
      setup_index_reg <= decode_index;
      setup_prof_reg <= decode_prof;
      setup_group_reg <= decode_group;
      setup_error_reg <= (decode_index == RI_NONE) ||
          (s_apb_pwrite && (decode_ro || s_apb_pstrb != 4'hF || !decode_value_ok));
      setup_hist_reg <= s_apb_paddr[5:2];
    end
  end

  assign s_apb_pready  = rst_n;
  // The read data is qualified by the setup-phase registers only, to keep
  // PENABLE and PWRITE off the path from the ports to PRDATA.
  assign s_apb_prdata  = (setup_read_reg && !setup_error_reg) ? read_value : 32'd0;
  assign s_apb_pslverr = access_done && setup_error_reg;

  // Write strobes
  wire write_engine_en = write_done && setup_index_reg == RI_ENGINE_EN;
  wire write_commit = write_done && setup_index_reg == RI_COMMIT;
  wire write_irq_status = write_done && setup_index_reg == RI_IRQ_STATUS;
  wire write_irq_enable = write_done && setup_index_reg == RI_IRQ_ENABLE;
  wire write_count_clear = write_done && setup_index_reg == RI_COUNT_CLEAR;
  wire count_clear = write_count_clear && s_apb_pwdata[0];

  // Profiles
  integer prof;
  always @(posedge clk) begin : profile_write
    integer field;
    if (!rst_n) begin
      for (prof = 0; prof < NPROF; prof = prof + 1) begin
        staging_reg[prof] <= PROFILE_RESET;
        active_reg[prof]  <= PROFILE_RESET;
      end
    end else begin
      if (write_done) begin
        case (setup_index_reg)
          RI_PROF_CTRL: begin
            staging_reg[setup_prof_reg][PF_CODE_LSB+:`EKT_CODE_W] <= s_apb_pwdata[1:0];
            staging_reg[setup_prof_reg][PF_LIMIT_LSB+:`EKT_LIMIT_W] <= s_apb_pwdata[10:8];
            staging_reg[setup_prof_reg][PF_ET_BIT] <= s_apb_pwdata[16];
            staging_reg[setup_prof_reg][PF_EXPORT_BIT] <= s_apb_pwdata[17];
            staging_reg[setup_prof_reg][PF_ADAPT_BIT] <= s_apb_pwdata[18];
            staging_reg[setup_prof_reg][PF_THR_LSB+:THR_W] <= s_apb_pwdata[24+:THR_W];
          end
          RI_PROF_SHORT: begin
            staging_reg[setup_prof_reg][PF_SROW_LSB+:`EKT_SHORT_W] <= s_apb_pwdata[5:0];
            staging_reg[setup_prof_reg][PF_SCOL_LSB+:`EKT_SHORT_W] <= s_apb_pwdata[21:16];
          end
          RI_PROF_ALPHA: begin
            for (field = 0; field < 4; field = field + 1) begin
              staging_reg[setup_prof_reg][PF_ALPHA_LSB+(setup_group_reg*4+field)*ALPHA_W+:ALPHA_W] <=
                  s_apb_pwdata[field*8+:ALPHA_W];
            end
          end
          RI_PROF_BETA: begin
            for (field = 0; field < 4; field = field + 1) begin
              staging_reg[setup_prof_reg][PF_BETA_LSB+(setup_group_reg*4+field)*BETA_W+:BETA_W] <=
                  s_apb_pwdata[field*8+:BETA_W];
            end
          end
          default: ;
        endcase
      end
      if (write_commit) begin
        for (prof = 0; prof < NPROF; prof = prof + 1) begin
          if (s_apb_pwdata[prof]) begin
            active_reg[prof] <= staging_reg[prof];
          end
        end
      end
    end
  end

  genvar gp;
  generate
    for (gp = 0; gp < NPROF; gp = gp + 1) begin : g_profile_out
      assign profiles[gp*PROFILE_W+:PROFILE_W] = active_reg[gp];
    end
  endgenerate

  // Engine mask and interrupt
  wire [`EKT_IRQ_W-1:0] irq_cause = {
    frame_event && frame_lenerr, frame_event && frame_fail, frame_event
  };
  wire [`EKT_IRQ_W-1:0] irq_clear = write_irq_status ? s_apb_pwdata[`EKT_IRQ_W-1:0] : {`EKT_IRQ_W{1'b0}};
  wire [`EKT_IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_cause;
  wire [`EKT_IRQ_W-1:0] irq_enable_next =
      write_irq_enable ? s_apb_pwdata[`EKT_IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_en_reg  <= {NENG{1'b1}};
      irq_status_reg <= {`EKT_IRQ_W{1'b0}};
      irq_enable_reg <= {`EKT_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      if (write_engine_en) begin
        engine_en_reg <= s_apb_pwdata[NENG-1:0];
      end
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg <= |(irq_status_next & irq_enable_next);
    end
  end

  assign engine_en = engine_en_reg;
  assign irq = irq_reg;

  // Skip sums, one cycle ahead of the counters
  reg [SKIP_SUM_W-1:0] row_sum;
  reg [SKIP_SUM_W-1:0] col_sum;
  reg [SKIP_SUM_W-1:0] z_sum;
  integer engine;
  always @(*) begin
    row_sum = {SKIP_SUM_W{1'b0}};
    col_sum = {SKIP_SUM_W{1'b0}};
    z_sum   = {SKIP_SUM_W{1'b0}};
    for (engine = 0; engine < NENG; engine = engine + 1) begin
      row_sum = row_sum + {{(SKIP_SUM_W - SKIP_INC_W) {1'b0}}, skip_row_inc[engine*SKIP_INC_W+:SKIP_INC_W]};
      col_sum = col_sum + {{(SKIP_SUM_W - SKIP_INC_W) {1'b0}}, skip_col_inc[engine*SKIP_INC_W+:SKIP_INC_W]};
      z_sum   = z_sum + {{(SKIP_SUM_W - SKIP_INC_W) {1'b0}}, skip_z_inc[engine*SKIP_INC_W+:SKIP_INC_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_row_sum_reg <= {SKIP_SUM_W{1'b0}};
      skip_col_sum_reg <= {SKIP_SUM_W{1'b0}};
      skip_z_sum_reg   <= {SKIP_SUM_W{1'b0}};
    end else begin
      skip_row_sum_reg <= row_sum;
      skip_col_sum_reg <= col_sum;
      skip_z_sum_reg   <= z_sum;
    end
  end

  // Counters saturate at all ones
  function [COUNT_W-1:0] sat_add;
    input [COUNT_W-1:0] value;
    input [SKIP_SUM_W-1:0] increment;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(COUNT_W + 1 - SKIP_SUM_W) {1'b0}}, increment};
      sat_add = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
    end
  endfunction

  function [COUNT_W-1:0] sat_inc;
    input [COUNT_W-1:0] value;
    input enable;
    begin
      sat_inc = (enable && value != {COUNT_W{1'b1}}) ? value + 1'b1 : value;
    end
  endfunction

  wire [`EKT_HALF_W-1:0] hist_bin = frame_half - 1'b1;
  integer bin;

  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      frames_reg    <= {COUNT_W{1'b0}};
      failures_reg  <= {COUNT_W{1'b0}};
      lenerrs_reg   <= {COUNT_W{1'b0}};
      skip_rows_reg <= {COUNT_W{1'b0}};
      skip_cols_reg <= {COUNT_W{1'b0}};
      skip_z_reg    <= {COUNT_W{1'b0}};
      for (bin = 0; bin < NHIST; bin = bin + 1) begin
        hist_reg[bin] <= {COUNT_W{1'b0}};
      end
    end else begin
      frames_reg    <= sat_inc(frames_reg, frame_event);
      failures_reg  <= sat_inc(failures_reg, frame_event && frame_fail);
      lenerrs_reg   <= sat_inc(lenerrs_reg, frame_event && frame_lenerr);
      skip_rows_reg <= sat_add(skip_rows_reg, skip_row_sum_reg);
      skip_cols_reg <= sat_add(skip_cols_reg, skip_col_sum_reg);
      skip_z_reg    <= sat_add(skip_z_reg, skip_z_sum_reg);
      for (bin = 0; bin < NHIST; bin = bin + 1) begin
        hist_reg[bin] <= sat_inc(hist_reg[bin], frame_event && hist_bin == bin[`EKT_HALF_W-1:0]);
      end
    end
  end

endmodule
