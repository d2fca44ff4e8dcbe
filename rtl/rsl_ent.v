// Rossland-VENC entropy coder
module rsl_ent (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush,
    input  wire                    gate_en,
    output wire                    active,
    output wire                    idle,

    // Levels in scan order
    input  wire                    s_level_valid,
    output wire                    s_level_ready,
    input  wire [16*15-1:0]        s_level_data,
    input  wire [79:0]             s_level_tag,

    // Slice data words, byte 0 at bits [7:0]; every slice starts a new word
    output wire                    m_word_valid,
    input  wire                    m_word_ready,
    output wire [255:0]            m_word_data,
    output wire [5:0]              m_word_bytes,
    output wire                    m_word_last,
    output wire [17:0]             m_word_slice
);

  // Placeholder until the unit body lands
  assign active = 1'b0;
  assign idle = 1'b1;
  assign s_level_ready = 1'b1;
  assign m_word_valid = 1'b0;
  assign m_word_data = 256'd0;
  assign m_word_bytes = 6'd0;
  assign m_word_last = 1'b0;
  assign m_word_slice = 18'd0;

endmodule
