// Rossland-VENC lane-count widths
//
// Included inside the body of a module that has a NUM_LANES parameter (2 or 3),
// after rsl_defs.vh. At NUM_LANES = 2 every name here equals the fixed width of
// rsl_defs.vh that it replaces.

// Each includer uses only some of these names
/* verilator lint_off UNUSEDPARAM */

// Coding core: coefficients and pairs per clock
localparam CORE_LANES = 8 * NUM_LANES;
localparam CORE_PAIRS = 4 * NUM_LANES;

// Row beat, fetch to DCT through the proxy. On three lanes a 4:4:4 beat holds
// the luma, Cb and Cr lines of one macroblock line, in that order from bit 0,
// under one tag and one place. Every other beat holds one line in slot 0.
localparam ROW_LINES = (NUM_LANES == 3) ? 3 : 1;
localparam ROW_LINE_W = 16 * SAMPLE_W;
localparam ROW_W = ROW_LINES * ROW_LINE_W;

// Scan-order beat tag, sbuf readers to counters and quantizer: a raster index
// per pair, then the fields of SCAN_SLICE_LSB to SCAN_FIELD at the same
// distances from CORE_SCAN_TAIL, then the padding count
localparam CORE_SCAN_TAIL = 6 * CORE_PAIRS;
localparam CORE_SCAN_TAG_W = CORE_SCAN_TAIL + 32;
localparam CORE_SCAN_SLICE_LSB = CORE_SCAN_TAIL + 0;
localparam CORE_SCAN_COMP = CORE_SCAN_TAIL + 18;
localparam CORE_SCAN_SLICE_FIRST = CORE_SCAN_TAIL + 19;
localparam CORE_SCAN_SLICE_LAST = CORE_SCAN_TAIL + 20;
localparam CORE_SCAN_COMP_FIRST = CORE_SCAN_TAIL + 21;
localparam CORE_SCAN_COMP_LAST = CORE_SCAN_TAIL + 22;
localparam CORE_SCAN_FRAME_LAST = CORE_SCAN_TAIL + 23;
localparam CORE_SCAN_ROUND = CORE_SCAN_TAIL + 24;
localparam CORE_SCAN_MBS_LSB = CORE_SCAN_TAIL + 25;
localparam CORE_SCAN_FIELD = CORE_SCAN_TAIL + 29;

// Padding of the last word of a component: the number of 4-pair groups at the
// top of the word that hold no coefficient (0, 1 or 2). Always 0 on two lanes.
localparam CORE_SCAN_PAD_LSB = CORE_SCAN_TAIL + 30;
localparam CORE_SCAN_PAD_W = 2;
localparam CORE_PAD_GROUP = 4;

/* verilator lint_on UNUSEDPARAM */
