// Shared widths, formats, descriptors and timing contracts of the detector.
package tgl_pkg;

  // SIZES
  localparam int MAX_LAYERS = 8;
  localparam int MAX_PORTS = 16;
  localparam int MAX_LEVELS = 2 * MAX_LAYERS;
  localparam int MAX_K = 8;
  localparam int NUM_PRB = 273;
  localparam int NUM_BANKS = 2;
  localparam int JOB_DEPTH = 512;
  localparam int WINDOW_RES = 2048;
  localparam int MAX_SYMBOLS = 14;
  localparam int LANES = 2;
  localparam int RE_CREDITS = 64;
  localparam int SOFT_RESET_CYCLES = 16;

  // INDEX WIDTHS
  localparam int PRB_W = 9;
  localparam int SLOT_W = $clog2(JOB_DEPTH);
  // Jobs are counted in push order one bit wider than a slot, so a side that is a full table ahead
  // of the oldest job never reads as the oldest.
  localparam int JOB_SEQ_W = SLOT_W + 1;
  localparam int LAYER_W = 4;
  localparam int PORT_W = 5;
  localparam int K_W = 4;
  localparam int SYM_W = 4;
  localparam int WIN_W = $clog2(WINDOW_RES);
  localparam int TAG_W = 8;
  localparam int CAP_W = 8;
  localparam int RE_IDX_W = 16;
  localparam int LEVEL_W = 4;
  localparam int PERM_W = MAX_LAYERS * 3;

  // STREAM WIDTHS
  localparam int AXIS_W = 256;
  localparam int AXIS_KEEP_W = AXIS_W / 8;
  localparam int TUSER_W = TAG_W + 1;
  localparam int AXIL_AW = 12;
  localparam int AXIL_DW = 32;

  // NUMBER FORMATS (signed S<int>.<frac>, unsigned U<int>.<frac>)
  localparam int DATA_W = 16;  // every data word
  localparam int H_FRAC = 11;  // H and y, S4.11
  localparam int SIGMA2_FRAC = 14;  // sigma^2 on s_ch, U2.14
  localparam int SIGMA_FRAC = 14;  // sigma, U1.14
  localparam int INV_S2_W = 24;  // 1/sigma^2, U14.10
  localparam int INV_S2_FRAC = 10;
  localparam int CORDIC_W = 28;  // QR array state, S13.14
  localparam int CORDIC_FRAC = 14;
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_KINV = 39797;  // round(2^16 / G16)
  localparam int CORDIC_KINV_W = 17;
  localparam int R_FRAC = 10;  // R out of the array, S5.10
  localparam int Q_FRAC = 14;  // Q1^H, S1.14
  localparam int DISP_FRAC = 8;  // displacement, S7.8
  localparam int RECIP_W = 24;  // 1/R_ii, U10.14
  localparam int RECIP_FRAC = 14;
  localparam int NROW_FRAC = 11;  // R_il / R_ii, S4.11
  localparam int R2_FRAC = 8;  // R_ll^2, U8.8
  localparam int CTR_FRAC = 8;  // y-hat and SIC centers, S7.8
  localparam int Z_W = 8;  // lattice integers and bounds
  localparam int METRIC_W = 24;  // partial metric, U18.6
  localparam int METRIC_FRAC = 6;
  localparam int LLR_SCALE_W = 32;  // 4a^2/sigma^2 times 4, U16.16
  localparam int LLR_W = 8;
  localparam int LLR_CLAMP = 127;
  localparam int DELTA_W = 24;  // stored metric difference, U18.6
  localparam int APR_W = 8;  // a priori LLR
  localparam int LABEL_W = MAX_LAYERS * 8;  // candidate bits [sorted layer][bit]
  localparam int GMOD_W = 16;  // 1/(2a), U3.13
  localparam int FOUR_A2_W = 24;  // 4a^2, U2.22

  // ENUMS
  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_QAM16  = 2'd1,
    MOD_QAM64  = 2'd2,
    MOD_QAM256 = 2'd3
  } mod_e;

  typedef enum logic [1:0] {
    PASS_DETECT  = 2'd0,
    PASS_STORE   = 2'd1,
    PASS_RESCORE = 2'd2,
    PASS_RSVD    = 2'd3
  } pass_e;

  typedef enum logic [1:0] {
    CTX_FREE  = 2'd0,
    CTX_BUSY  = 2'd1,
    CTX_READY = 2'd2
  } ctx_state_e;

  typedef enum logic [2:0] {
    WAIT_NONE   = 3'd0,
    WAIT_S_CH   = 3'd1,
    WAIT_S_RE   = 3'd2,
    WAIT_S_APR  = 3'd3,
    WAIT_CTX    = 3'd4,
    WAIT_EGRESS = 3'd5
  } wait_e;

  // JOB DESCRIPTOR
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [WIN_W-1:0]   win_base;
    logic               bank;
    logic [CAP_W-1:0]   swap_cap;
    pass_e              pass;
    logic [K_W-1:0]     k;
    mod_e               modulation;
    logic [PORT_W-1:0]  ports;
    logic [LAYER_W-1:0] layers;
    logic [SYM_W-1:0]   symbols;
    logic [PRB_W-1:0]   prb_count;
    logic [PRB_W-1:0]   first_prb;
  } job_desc_t;

  // PER-RE SIDEBAND
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [TAG_W-1:0]    tag;
    logic [RE_IDX_W-1:0] re_index;
    logic                bank;
    logic [PRB_W-1:0]    prb;
    logic                entry;         // consumer cache entry of the PRB run
    logic                lane;
    logic                first_of_run;
    logic                last_of_job;
    logic                erasure;
    logic                error;
    logic                job_error;     // framing error flagged on the job's last beat only
    logic [LAYER_W-1:0]  layers;
    logic [PORT_W-1:0]   ports;
    mod_e                modulation;
    logic [K_W-1:0]      k;
    pass_e               pass;
    logic [WIN_W-1:0]    win_addr;
  } re_sb_t;

  // SORTED MATRIX HEADER (channel ingress to QR)
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic                bank;
    logic [PRB_W-1:0]    prb;
    logic [LAYER_W-1:0]  layers;
    logic [PORT_W-1:0]   ports;
    mod_e                modulation;
    logic [CAP_W-1:0]    swap_cap;
    logic [PERM_W-1:0]   perm;        // perm[3k+:3] is the original layer at sorted position k
    logic [DATA_W-1:0]   sigma2;
    logic [DATA_W-1:0]   sigma;
    logic [INV_S2_W-1:0] inv_s2;
    logic                error;
  } mat_hdr_t;

  // CONTEXT PREPARATION BEATS
  // Order per context: TINV 0-7, T 0-7 and BOUNDS (reduction builds only), DIAG 0-1, RCOL 0-15,
  // QROW 0-15. DIAG and BOUNDS always come before the first RCOL.
  typedef enum logic [2:0] {
    PREP_DIAG   = 3'd0,  // index 0: recip_i at [24i+:24]; index 1: d_i at [16i+:16]
    PREP_RCOL   = 3'd1,  // index l: R[i][l] at [16i+:16], S5.10
    PREP_QROW   = 3'd2,  // index r: Q[r][m] at [16m+:16], S1.14
    PREP_T      = 3'd3,  // index b: T[2b+i][j] at [256i+16j+:16]
    PREP_TINV   = 3'd4,  // index b: Tinv[2b+i][j] at [256i+16j+:16]
    PREP_BOUNDS = 3'd5   // zmin_l at [8l+:8], zmax_l at [128+8l+:8]
  } prep_kind_e;

  localparam int PREP_W = 512;
  localparam int PREP_BEATS_QR = 34;  // DIAG 0-1, RCOL 0-15, QROW 0-15
  localparam int PREP_T_BEATS = 8;  // beats of T, and as many of Tinv
  localparam int PREP_BEATS_LLL = 50;  // TINV 0-7, T 0-7, then the QR beats
  localparam int PREP_BEATS_LR = 51;  // with BOUNDS after T 7

  typedef struct packed {
    logic             cap_reached;
    logic             overflow;
    logic             degenerate;
    logic [CAP_W-1:0] swaps;
  } lll_status_t;

  // LATTICE REDUCTION
  localparam int T_W = 16;  // T and Tinv entries, S15.0 within [-T_MAX, T_MAX]
  localparam int T_MAX = 32767;
  localparam int MU_MAX = 32767;
  localparam int Z_MAX = 127;  // lattice integers and bounds within [-Z_MAX, Z_MAX]
  localparam int RHO2_W = 32;  // a^2 + c^2 of S5.10 codes, fraction 20
  localparam int RHO2_MIN = 1 << 10;  // smaller a^2 + c^2 is taken times 2^RHO2_SCALE
  localparam int RHO2_SCALE = 10;  // a and c times 2^(RHO2_SCALE / 2)
  localparam int INVSQRT_W = 24;  // 1/rho, U5.18
  localparam int INVSQRT_FRAC = 18;
  localparam int INVSQRT_ITER = 20;
  localparam int GIVENS_FRAC = 14;  // cg and sg, S1.14
  localparam int DEFAULT_SWAP_CAP = 16;
  localparam int CLEANUP_SWAPS = 16;  // a clean-up for every 16 swaps of the cap, at least one
  localparam int LLL_LAT_MAX = 546;  // last QR beat in to last reduced beat out, cap 16

  // CONSUMER CACHE RECORDS
  typedef struct packed {
    logic [MAX_LEVELS-1:0][DATA_W-1:0] column;  // R_il / R_ii for i < l, S4.11
    logic [DATA_W-1:0]                 r2;
    logic signed [Z_W-1:0]             zmin;
    logic signed [Z_W-1:0]             zmax;
  } kb_level_t;

  // LLR load beat 0; beats 1 to 8 carry T rows 2(b-1) and 2(b-1)+1 in PREP_T packing
  typedef struct packed {
    logic [PERM_W-1:0]   perm;
    logic [DATA_W-1:0]   sigma2;
    logic [INV_S2_W-1:0] inv_s2;
    logic                error;
  } llr_base_t;

  localparam int LLR_LD_BEATS_LR = 9;
  localparam int LLR_LD_BEAT_W = $clog2(LLR_LD_BEATS_LR);

  localparam int ROT_BEATS = 18;  // 16 rows of Q, then reciprocals, then displacement
  localparam int ROT_BEAT_RECIP = 16;
  localparam int ROT_BEAT_DISP = 17;

  // CANDIDATES
  typedef struct packed {
    logic                           valid;
    logic [METRIC_W-1:0]            metric;
    logic [MAX_LEVELS-1:0][Z_W-1:0] z;
  } cand_t;

  localparam int CAND_PER_BEAT = 2;
  localparam int LIST_BEATS = MAX_K / CAND_PER_BEAT;

  // RE PATH TIMING CONTRACT
  // Offsets count from the cycle an RE is valid at the rotation input.
  localparam int RE_CYCLES = 4;
  localparam int RUN_RES = 12;
  localparam int RUN_CYCLES = RUN_RES * RE_CYCLES;
  localparam int ROT_LAT = 12;  // to the root stage input of its lane
  localparam int KB_ROOT_LAT = 6;
  localparam int KB_STAGE_LAT = 11;
  localparam int KB_DRAIN = MAX_K - 1;
  localparam int KB_REJOIN_LAT = 2;
  localparam int KB_LAT = KB_ROOT_LAT + (MAX_LEVELS - 1) * KB_STAGE_LAT + KB_DRAIN + KB_REJOIN_LAT;
  localparam int LLR_LAT = 15;
  localparam int LOAD_LEAD = RUN_CYCLES;  // trigger to the run's first RE at rot, at least
  localparam int LOAD_SLACK = 24;  // a consumer's entry is written this many cycles after its first use offset

  function automatic int stage_start(input int stage);
    return ROT_LAT + ((stage == 0) ? 0 : KB_ROOT_LAT + (stage - 1) * KB_STAGE_LAT);
  endfunction

  localparam int LLR_START = ROT_LAT + KB_LAT;

  // CONSTELLATION CONSTANTS
  function automatic logic [GMOD_W-1:0] g_mod(input mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 16'd5793;
      MOD_QAM16: return 16'd12953;
      MOD_QAM64: return 16'd26545;
      default:   return 16'd53405;
    endcase
  endfunction

  function automatic logic [FOUR_A2_W-1:0] four_a2(input mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 24'd8388608;
      MOD_QAM16: return 24'd1677722;
      MOD_QAM64: return 24'd399458;
      default:   return 24'd98690;
    endcase
  endfunction

  function automatic int bits_per_symbol(input mod_e modulation);
    return 2 * (int'(modulation) + 1);
  endfunction

  function automatic logic signed [Z_W-1:0] omega_min(input mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 8'sd0;
      MOD_QAM16: return -8'sd1;
      MOD_QAM64: return -8'sd3;
      default:   return -8'sd7;
    endcase
  endfunction

  function automatic logic signed [Z_W-1:0] omega_max(input mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 8'sd1;
      MOD_QAM16: return 8'sd2;
      MOD_QAM64: return 8'sd4;
      default:   return 8'sd8;
    endcase
  endfunction

endpackage
