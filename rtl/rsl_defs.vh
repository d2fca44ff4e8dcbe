// Rossland-VENC shared constants
//
// Included inside module bodies, so every name is a localparam of the
// including module.

// Sample and coefficient widths
localparam SAMPLE_W = 12;
localparam COEF_W = 16;
localparam PAIR_W = 2 * COEF_W;
localparam LEVEL_W = 15;
localparam LEVEL_MAX = 16383;
localparam LANES = 16;
localparam PAIRS = 8;

// Scales and matrices
localparam SCALE_W = 7;
localparam NUM_SCALES = 64;
localparam MATRIX_W = 64 * 8;

// Frame geometry limits
localparam MB_COL_W = 10;
localparam MB_ROW_W = 9;
localparam WIDTH_W = 14;
localparam HEIGHT_W = 13;
localparam SLICE_W = 18;
localparam ADDR_W = 40;
localparam AXI_ID_W = 4;

// Bitstream layout
localparam FRAME_HDR_BYTES = 160;
localparam SLICE_HDR_BYTES = 4;
localparam SLICE_BYTES_W = 16;
localparam FRAME_MAGIC = 32'h52534C56;
localparam FORMAT_VERSION = 8'd1;
localparam FORMAT_VERSION_FIELDS = 8'd2;

// Interlaced frames: frame header fields and field modes
localparam FIELD_MODE_OFFSET = 25;
localparam FIRST_SLICES_OFFSET = 28;
localparam FIELD_MODE_PROGRESSIVE = 8'd0;
localparam FIELD_MODE_TOP_FIRST = 8'd1;
localparam FIELD_MODE_BOTTOM_FIRST = 8'd2;

// Quarter-resolution proxy: frame header flag and smallest source size
localparam PROXY_FLAG_OFFSET = 26;
localparam PROXY_MIN_SIZE = 32;

// Code families
localparam DC_RICE_LIMIT = 3;
localparam DC_ESC_ONES = 16;
localparam DC_ESC_BITS = 16;
localparam RUN_RICE_LIMIT = 2;
localparam RUN_ESC_ONES = 5;
localparam RUN_ESC_BITS = 12;
localparam LEVEL_RICE_LIMIT = 3;
localparam LEVEL_ESC_BITS = 14;
localparam TOKEN_MAX_BITS = 32;
localparam STATE_W = 3;
localparam DC_STATE_INIT = 3'd3;
localparam RUN_STATE_INIT = 3'd0;
localparam LEVEL_STATE_INIT = 3'd0;

// Alpha plane
localparam ALPHA_FLAG_OFFSET = 24;
localparam ALPHA_HDR_BYTES = 2;
localparam ALPHA_BYTES_W = 14;
localparam ALPHA_SAMPLES = 8;
localparam ALPHA_RUN_RICE_LIMIT = 2;
localparam ALPHA_RUN_ESC_ONES = 5;
localparam ALPHA_RUN_ESC_BITS = 12;
localparam ALPHA_VALUE_RICE_LIMIT = 3;
localparam ALPHA_VALUE_ESC_BITS = 12;
localparam ALPHA_RUN_STATE_INIT = 3'd0;
localparam ALPHA_VALUE_STATE_INIT = 3'd0;
localparam ALPHA_WORD_W = 256;
localparam ALPHA_WORDS_PER_MB = 32;

// Alpha line tag, fetch to rsl_alpha
localparam ALPHA_TAG_W = 32;
localparam ALPHA_TAG_LINE_LSB = 0;
localparam ALPHA_TAG_LINE_W = 4;
localparam ALPHA_TAG_SLICE_FIRST = 4;
localparam ALPHA_TAG_SLICE_LAST = 5;
localparam ALPHA_TAG_GROUP_LAST = 6;
localparam ALPHA_TAG_FRAME_LAST = 7;
localparam ALPHA_TAG_SLICE_LSB = 8;

// Row and alpha line placing, fetch to rsl_proxy
localparam PLACE_W = 40;
localparam PLACE_CHROMA = 0;
localparam PLACE_HALF = 1;
localparam PLACE_LINE_LSB = 2;
localparam PLACE_LINE_W = 4;
localparam PLACE_COL_LSB = 6;
localparam PLACE_COL_W = 10;
localparam PLACE_COL_LAST = 16;
localparam PLACE_TILE_END = 17;
localparam PLACE_ROW_LSB = 18;
localparam PLACE_ROW_W = 9;
localparam PLACE_FIELD = 27;
localparam PLACE_LAST_LINE_LSB = 28;
localparam PLACE_LAST_LINE_W = 4;
localparam PLACE_LAST_X_LSB = 32;
localparam PLACE_LAST_X_W = 8;

// Block-pair tag, fetch to sbuf through the DCT
localparam TAG_W = 32;
localparam TAG_COMP = 0;
localparam TAG_PAIR_LSB = 1;
localparam TAG_PAIR_W = 2;
localparam TAG_MB_LSB = 3;
localparam TAG_MB_W = 3;
localparam TAG_MB_LAST_PAIR = 6;
localparam TAG_GROUP_LAST_MB = 7;
localparam TAG_FRAME_LAST_GROUP = 8;
localparam TAG_GROUP_MBS_LSB = 9;
localparam TAG_GROUP_MBS_W = 4;
localparam TAG_FIRST_SLICE_LSB = 13;

// Scan-order beat tag, sbuf readers to counters and quantizer
localparam SCAN_TAG_W = 80;
localparam SCAN_RASTER_LSB = 0;
localparam SCAN_RASTER_W = 6;
localparam SCAN_SLICE_LSB = 48;
localparam SCAN_COMP = 66;
localparam SCAN_SLICE_FIRST = 67;
localparam SCAN_SLICE_LAST = 68;
localparam SCAN_COMP_FIRST = 69;
localparam SCAN_COMP_LAST = 70;
localparam SCAN_FRAME_LAST = 71;
localparam SCAN_ROUND = 72;
localparam SCAN_MBS_LSB = 73;
localparam SCAN_MBS_W = 4;
localparam SCAN_FIELD = 77;

// Slice size record, counters to search (per counter, luma and chroma bytes)
localparam SIZE_W = 32;
localparam SIZE_LUMA_LSB = 0;
localparam SIZE_CHROMA_LSB = 16;

// Slice information record, search to pack
localparam INFO_W = 96;
localparam INFO_SLICE_LSB = 0;
localparam INFO_SCALE_LSB = 18;
localparam INFO_LUMA_LSB = 25;
localparam INFO_CHROMA_LSB = 41;
localparam INFO_BYTES_LSB = 57;
localparam INFO_FRAME_LAST = 73;
localparam INFO_OVERRUN = 74;
localparam INFO_ALPHA_LSB = 75;

// Register map (byte offsets on the AXI4-Lite slave)
localparam REG_ID = 12'h000;
localparam REG_STATUS = 12'h004;
localparam REG_CONTROL = 12'h008;
localparam REG_IRQ_STATUS = 12'h00C;
localparam REG_IRQ_ENABLE = 12'h010;
localparam REG_ERROR = 12'h014;
localparam REG_SUBMIT = 12'h018;
localparam REG_RESULT = 12'h020;
localparam REG_RESULT_BYTES = 12'h024;
localparam REG_RESULT_POP = 12'h028;
localparam REG_RESULT_PROXY_BYTES = 12'h02C;
localparam REG_CONFIG = 12'h030;
localparam REG_Y_ADDR_LO = 12'h100;
localparam REG_Y_ADDR_HI = 12'h104;
localparam REG_CB_ADDR_LO = 12'h108;
localparam REG_CB_ADDR_HI = 12'h10C;
localparam REG_CR_ADDR_LO = 12'h110;
localparam REG_CR_ADDR_HI = 12'h114;
localparam REG_Y_STRIDE = 12'h118;
localparam REG_C_STRIDE = 12'h11C;
localparam REG_OUT_ADDR_LO = 12'h120;
localparam REG_OUT_ADDR_HI = 12'h124;
localparam REG_OUT_SIZE = 12'h128;
localparam REG_INDEX_ADDR_LO = 12'h12C;
localparam REG_INDEX_ADDR_HI = 12'h130;
localparam REG_SIZE = 12'h134;
localparam REG_FORMAT = 12'h138;
localparam REG_TARGET = 12'h13C;
localparam REG_TAG = 12'h140;
localparam REG_ALPHA_ADDR_LO = 12'h144;
localparam REG_ALPHA_ADDR_HI = 12'h148;
localparam REG_ALPHA_STRIDE = 12'h14C;
localparam REG_PROXY_Y_ADDR_LO = 12'h150;
localparam REG_PROXY_Y_ADDR_HI = 12'h154;
localparam REG_PROXY_CB_ADDR_LO = 12'h158;
localparam REG_PROXY_CB_ADDR_HI = 12'h15C;
localparam REG_PROXY_CR_ADDR_LO = 12'h160;
localparam REG_PROXY_CR_ADDR_HI = 12'h164;
localparam REG_PROXY_ALPHA_ADDR_LO = 12'h168;
localparam REG_PROXY_ALPHA_ADDR_HI = 12'h16C;
localparam REG_PROXY_Y_STRIDE = 12'h170;
localparam REG_PROXY_C_STRIDE = 12'h174;
localparam REG_PROXY_OUT_ADDR_LO = 12'h178;
localparam REG_PROXY_OUT_ADDR_HI = 12'h17C;
localparam REG_PROXY_OUT_SIZE = 12'h180;
localparam REG_PROXY_INDEX_ADDR_LO = 12'h184;
localparam REG_PROXY_INDEX_ADDR_HI = 12'h188;
localparam REG_PROXY_TARGET = 12'h18C;
localparam REG_MATRIX_Y = 12'h200;
localparam REG_MATRIX_C = 12'h240;
localparam REG_ACTIVITY = 12'h400;
localparam REG_ID_VALUE = 32'h52560001;

// REG_CONFIG fields
localparam CONFIG_LANES_LSB = 0;
localparam CONFIG_READ_BEAT_LSB = 8;
localparam CONFIG_PLANE_ALIGN_LSB = 16;

// REG_STATUS fields
localparam STATUS_IDLE = 0;
localparam STATUS_BUSY = 1;
localparam STATUS_QUEUE_FULL = 2;
localparam STATUS_RESULT_VALID = 3;
localparam STATUS_QUEUE_LSB = 8;
localparam STATUS_RESULTS_LSB = 12;

// REG_CONTROL fields
localparam CONTROL_ABORT = 0;
localparam CONTROL_STOP = 1;

// Interrupt bits (REG_IRQ_STATUS and REG_IRQ_ENABLE)
localparam IRQ_DONE = 0;
localparam IRQ_ERROR = 1;
localparam IRQ_QUEUE_SPACE = 2;

// REG_ERROR sticky bits
localparam ERROR_SUBMIT_FULL = 0;
localparam ERROR_POP_EMPTY = 1;

// REG_FORMAT fields
localparam FORMAT_CHROMA_LSB = 0;
localparam FORMAT_CHROMA_W = 2;
localparam FORMAT_DEPTH_LSB = 8;
localparam FORMAT_DEPTH_W = 4;
localparam FORMAT_SLICE_MBS_LSB = 16;
localparam FORMAT_SLICE_MBS_W = 4;
localparam FORMAT_ALPHA = 24;
localparam FORMAT_INTERLACED = 25;
localparam FORMAT_BOTTOM_FIRST = 26;
localparam FORMAT_PROXY = 27;
localparam CHROMA_422 = 2'd0;
localparam CHROMA_444 = 2'd1;

// Result word codes (REG_RESULT bits 3:0), index-valid bit and tag
localparam RESULT_OK = 4'd0;
localparam RESULT_READ_ERROR = 4'd1;
localparam RESULT_WRITE_ERROR = 4'd2;
localparam RESULT_OVERFLOW = 4'd3;
localparam RESULT_ABORTED = 4'd4;
localparam RESULT_INVALID = 4'd5;
localparam RESULT_INDEX_VALID = 4;
localparam RESULT_PROXY_INDEX_VALID = 5;
localparam RESULT_PROXY_PASS = 6;
localparam RESULT_TAG_LSB = 16;

// Queue depths
localparam QUEUE_DEPTH = 8;
localparam RESULT_DEPTH = 8;
