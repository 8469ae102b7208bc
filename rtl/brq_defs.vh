// Shared widths, fields and codes of the acquisition engine
`ifndef BRQ_DEFS_VH
`define BRQ_DEFS_VH

// SIZES
`define BRQ_NCTX          8
`define BRQ_CTX_W         3
`define BRQ_NCELL         32
`define BRQ_CELL_W        5
`define BRQ_NCODE         32
`define BRQ_CODE_W        5
`define BRQ_NSAT          16
`define BRQ_SAT_W         4
`define BRQ_NENTRY        32
`define BRQ_ENTRY_W       5
`define BRQ_NPHASE        2048
`define BRQ_PHASE_W       11
`define BRQ_LANES         4
`define BRQ_SLOT_CYCLES   512
`define BRQ_SLOT_W        9
`define BRQ_CHIPS         1023

// Jobs a context holds from descriptor fetch to record, and the job number that names one
`define BRQ_NJOB          8
`define BRQ_JOB_W         3
// Detection result buffers
`define BRQ_NRESBUF       8
`define BRQ_RESBUF_W      4

// EPOCHS AND SPANS
`define BRQ_EPOCH_W       16
`define BRQ_SPAN_W        5
`define BRQ_SPAN_MAX      20
`define BRQ_NC_W          8
`define BRQ_RING_MS       128
`define BRQ_RING_MS_W     7
`define BRQ_WIN_LEN_W     8

// SAMPLE RING
`define BRQ_BEAT_W        16
`define BRQ_RING_WORD_W   256
`define BRQ_RING_AW       12
`define BRQ_WORDS_PER_MS  32
`define BRQ_BEATS_PER_MS  512

// DATAPATH FORMATS
`define BRQ_FCW_W         32
`define BRQ_RATE_W        32
`define BRQ_DRIFT_W       16
`define BRQ_DRIFT_FRAC    12
`define BRQ_FOLD_W        12
`define BRQ_DATA_W        16
`define BRQ_SPEC_W        8
`define BRQ_ACC_W         24
`define BRQ_EXP_W         7
`define BRQ_AEXP_W        8
`define BRQ_THR_W         8
`define BRQ_FRAC_W        6
`define BRQ_WEIGHT_W      6

// Lane vectors: lane l occupies bits [l*W +: W], I in the low half of a complex word
`define BRQ_CPLX_W        (2 * `BRQ_DATA_W)
`define BRQ_LANE_DATA_W   (`BRQ_LANES * `BRQ_CPLX_W)
`define BRQ_LANE_ACC_W    (`BRQ_LANES * `BRQ_ACC_W)
`define BRQ_LANE_PHASE_W  (`BRQ_LANES * `BRQ_PHASE_W)
`define BRQ_SPEC_WORD_W   (`BRQ_LANES * 2 * `BRQ_SPEC_W)
`define BRQ_SPEC_AW       14

// Source latency: a launched slot's first sample leaves fold and code this many cycles after launch
`define BRQ_SRC_LAT       4
// Spectrum cache read latency in cycles
`define BRQ_SPEC_RD_LAT   2
// Longest wait of a detection read on the accumulator banks
`define BRQ_DET_RD_MAX    8

// SLOT KINDS
`define BRQ_KIND_IDLE     2'd0
`define BRQ_KIND_BLOCK    2'd1
`define BRQ_KIND_FILL     2'd2
`define BRQ_KIND_SCAN     2'd3

// SLOT TAG FIELDS
// Bits 71:65 are spare and travel with the tag.
`define BRQ_TAG_W         72
`define BRQ_TAG_KIND      1:0
`define BRQ_TAG_CTX       4:2
`define BRQ_TAG_JOB       7:5
`define BRQ_TAG_CELL      12:8
`define BRQ_TAG_ORD       17:13
`define BRQ_TAG_SAT       21:18
`define BRQ_TAG_CFIRST    22
`define BRQ_TAG_CLAST     23
`define BRQ_TAG_JFIRST    24
`define BRQ_TAG_JLAST     25
`define BRQ_TAG_DLO       26
`define BRQ_TAG_DHI       27
`define BRQ_TAG_ENTRY     32:28
`define BRQ_TAG_SLIDE     43:33
`define BRQ_TAG_EXP       50:44
`define BRQ_TAG_NCLOG     54:51
`define BRQ_TAG_THR       62:55
`define BRQ_TAG_SATLAST   63
`define BRQ_TAG_GEN       64
`define BRQ_TAG_SPARE     71:65

// AXI
`define BRQ_AXI_AW        32
`define BRQ_AXI_DW        64
`define BRQ_AXI_LENW      8
`define BRQ_AXIL_AW       12
`define BRQ_AXIL_DW       32
`define BRQ_AXI_RESP_OKAY   2'b00
`define BRQ_AXI_RESP_SLVERR 2'b10
`define BRQ_AXI_BURST_INCR  2'b01

// DESCRIPTOR (64-bit words); word 0 fields
`define BRQ_DESC_WORDS    64
`define BRQ_D0_EPOCH      15:0
`define BRQ_D0_SPAN       20:16
`define BRQ_D0_NC         31:24
`define BRQ_D0_NCELL      37:32
`define BRQ_D0_NSAT       44:40
`define BRQ_D0_SIGN       48
`define BRQ_D0_CD         49
`define BRQ_D0_THR        63:56
// word 1
`define BRQ_D1_JOBID      31:0
`define BRQ_D1_RESADDR    63:32
// satellite word
`define BRQ_DS_CODE       4:0
`define BRQ_DS_RATE       63:32
// cell word
`define BRQ_DC_SAT        3:0
`define BRQ_DC_CELL       12:8
`define BRQ_DC_DRIFT      31:16
`define BRQ_DC_FCW        63:32

// RECORD (two 64-bit words); word 0 fields
`define BRQ_RECORD_BYTES  16
`define BRQ_R0_JOBID      31:0
`define BRQ_R0_STATUS     33:32
`define BRQ_R0_CAUSE      39:36
`define BRQ_R0_SAT        40
`define BRQ_R0_NSAT       52:48
`define BRQ_R0_AEXP       63:56
// word 1
`define BRQ_R1_INDEX      15:0

`define BRQ_STATUS_DONE     2'd0
`define BRQ_STATUS_REJECTED 2'd1
`define BRQ_STATUS_ABORTED  2'd2
`define BRQ_STATUS_FAILED   2'd3

// REJECT AND FAIL CAUSES
`define BRQ_CAUSE_NONE      4'd0
`define BRQ_CAUSE_COUNT     4'd1
`define BRQ_CAUSE_REGION    4'd2
`define BRQ_CAUSE_WINDOW    4'd3
`define BRQ_CAUSE_CAPTURE   4'd4
`define BRQ_CAUSE_CODE      4'd5
`define BRQ_CAUSE_SIGN      4'd6
`define BRQ_CAUSE_ORDER     4'd7
`define BRQ_CAUSE_CD        4'd8
`define BRQ_CAUSE_SPAN      4'd9
`define BRQ_CAUSE_RESULT    4'd10

// RESULT PEAK WORDS (two 64-bit words per peak)
`define BRQ_P0_VALUE      23:0
`define BRQ_P0_PHASE      40:24
`define BRQ_P0_ORD        45:41
`define BRQ_P0_DFRAC      52:46
`define BRQ_P0_DET        53
`define BRQ_P0_EDGE       54
`define BRQ_P0_VALID      55
`define BRQ_P1_MEAN       23:0
`define BRQ_PEAKS         4

// DETECTION RESULT AREAS
// One area per context and one per result buffer, each with the ranked peaks of every
// satellite. An area entry holds peak word 0, the mean of word 1 and the grid index.
`define BRQ_AREA_W        4
`define BRQ_AREA_AW       (`BRQ_AREA_W + `BRQ_SAT_W + 2)
`define BRQ_PEAK_DATA_W   (`BRQ_P0_VALID + 1 + `BRQ_ACC_W)
`define BRQ_AREA_MEAN     (`BRQ_P0_VALID + 1)
`define BRQ_AREA_INDEX    `BRQ_PEAK_DATA_W
`define BRQ_AREA_DATA_W   (`BRQ_PEAK_DATA_W + `BRQ_PHASE_W)

// FOLD BUFFERS
// A ring word enters in quarters of sixteen 2-bit I and Q samples. A buffer row holds the
// 32 folded samples of two quarters, and a buffer holds the rows of one millisecond.
`define BRQ_QUARTER_W     (`BRQ_RING_WORD_W / 4)
`define BRQ_WIPE_LANES    (`BRQ_QUARTER_W / 4)
`define BRQ_WIPE_W        7
`define BRQ_FOLD_ROW_W    (4 * `BRQ_WIPE_LANES * `BRQ_FOLD_W)
`define BRQ_FOLD_ROWS_AW  ($clog2(`BRQ_WORDS_PER_MS) + 1)

// COLLECTIVE DETECTION
`define BRQ_CAUSE_GEOMETRY  4'd11

// Tag spare bits used by scan slots
`define BRQ_TAG_SFIRST    65
`define BRQ_TAG_SLAST     66
`define BRQ_TAG_SSTATE    67
// Set on every block slot of a CD job
`define BRQ_TAG_CD        68

// CD descriptor words, placed right after the cell words
`define BRQ_CD_DESC_WORDS 3
`define BRQ_G0_GEOADDR    31:0
`define BRQ_G0_NTOP       35:32
`define BRQ_G0_THLOG      43:40
`define BRQ_G0_NRHO       55:48
`define BRQ_G1_RSTEP      15:0
`define BRQ_G1_BSTEP      23:16
`define BRQ_G1_NBIAS      40:32
`define BRQ_G2_FRSTEP     15:0
`define BRQ_G2_FRN        18:16
`define BRQ_G2_FTSTEP     31:24
`define BRQ_G2_FTN        34:32
`define BRQ_G2_FBSTEP     45:40
`define BRQ_G2_FBN        50:48
`define BRQ_GEOADDR_ALIGN 7

// Grid limits
`define BRQ_CD_KMIN       2
`define BRQ_CD_NTOP       8
`define BRQ_CD_THLOG_MAX  8
`define BRQ_CD_NRHO_MAX   64
`define BRQ_CD_BSTEP_MAX  7
`define BRQ_CD_NBIAS_MAX  256
`define BRQ_CD_FBSTEP_MAX 56
`define BRQ_CD_SCAN_MAX   (1 << 20)
`define BRQ_CD_SCAN_W     21

// Geometry word
`define BRQ_GEO_TAUREF    23:0
`define BRQ_GEO_HN        39:24
`define BRQ_GEO_HE        55:40
`define BRQ_GEO_WGT       63:56

// Scan arithmetic
`define BRQ_CD_SIN_N      1024
`define BRQ_CD_SIN_W      16
`define BRQ_CD_THETA_W    10
`define BRQ_CD_PROJ_W     24
`define BRQ_CD_TAU_W      32
`define BRQ_CD_TAU_FRAC   21
`define BRQ_CD_INTERP_W   8
`define BRQ_CD_RECIP_W    16
`define BRQ_CD_MEXP_W     5
`define BRQ_CD_W_W        16
`define BRQ_CD_CONTRIB_W  16
`define BRQ_CD_METRIC_W   20
`define BRQ_CD_RHO_W      24
`define BRQ_CD_BIAS_W     16
`define BRQ_CD_NSTATE     2

// Scan slot budget in cycles at ncacc, and the scan's fixed overheads
`define BRQ_CD_BUDGET_START 96
`define BRQ_CD_BUDGET       416
`define BRQ_CD_BEARING_MIN  32
`define BRQ_CD_GRID_GAP     64
// Latest cycle of the slot after a cell's last block by which det delivers its mean
`define BRQ_CD_MEAN_BY      40

// CD result, byte offsets from RESADDR + 64 NSAT
`define BRQ_CD_RES_FINE   0
`define BRQ_CD_RES_COARSE 128
`define BRQ_CD_RES_SAT    256
`define BRQ_C0_METRIC     19:0
`define BRQ_C0_THETA      29:20
`define BRQ_C0_RHO        55:32
`define BRQ_C0_VALID      63
`define BRQ_C1_BIAS       15:0
`define BRQ_CS_PHASE      18:0
`define BRQ_CS_CONTRIB    35:20
`define BRQ_CS_VALUE      63:40

`endif
