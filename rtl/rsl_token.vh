// Rossland-VENC token fields
//
// Included inside module bodies. One lane's token is TOKEN_W bits. A DC
// token keeps its mapped value where an AC token keeps its level.

// Each includer uses only some of these names
/* verilator lint_off UNUSEDPARAM */

localparam MAG_W = 19;
localparam RECIP_W = 17;
localparam CODE_LEN_W = 6;
localparam CODE_BITS_W = 32;

localparam TOKEN_W = 29;
localparam TOKEN_KIND_LSB = 0;
localparam TOKEN_KIND_W = 2;
localparam TOKEN_SIGN = 2;
localparam TOKEN_LEVEL_LSB = 3;
localparam TOKEN_LEVEL_W = 14;
localparam TOKEN_RUN_LSB = 17;
localparam TOKEN_RUN_W = 12;
localparam TOKEN_DC_LSB = 3;
localparam TOKEN_DC_W = 16;

localparam [1:0] KIND_NONE = 2'd0;
localparam [1:0] KIND_DC = 2'd1;
localparam [1:0] KIND_AC = 2'd2;
localparam [1:0] KIND_END = 2'd3;

// Chain states of one lane: DC, run, level
localparam STATES_W = 9;
localparam STATE_DC_LSB = 0;
localparam STATE_RUN_LSB = 3;
localparam STATE_LEVEL_LSB = 6;
/* verilator lint_on UNUSEDPARAM */
