// Three-lane cover points of the top-level tests

// Luma pairs of DCT lane 0
module rsl_cover_lanes3_dct (
    input logic       clk,
    input logic       clear,
    input logic       col_valid,
    input logic       col_right,
    input logic [2:0] col
);

  // The last column of block 2i+1 joins the held column of block 2i
  c_lanes3_luma_pair :
  cover property (@(posedge clk) disable iff (clear) col_valid && col_right && col == 3'd7);

endmodule

// Slice buffer fill
module rsl_cover_lanes3_fill (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       cfg_chroma444,
    input logic [1:0] wr_valid,
    input logic       skid_valid,
    input logic       luma_clash,
    input logic       release_valid
);

  c_lanes3_write_peak :
  cover property (@(posedge clk) disable iff (rst || flush) wr_valid == 2'b11);
  c_lanes3_luma_wait :
  cover property (@(posedge clk) disable iff (rst || flush) skid_valid && luma_clash);
  c_lanes3_release :
  cover property (@(posedge clk) disable iff (rst || flush) release_valid && cfg_chroma444);

endmodule

// Slice buffer readers
module rsl_cover_lanes3_read (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       issue,
    input logic       scan_fresh,
    input logic       m_valid,
    input logic       m_ready,
    input logic [1:0] pad
);

  logic taken;
  assign taken = m_valid && m_ready;

  c_lanes3_padded_word :
  cover property (@(posedge clk) disable iff (rst || flush) taken && pad != 2'd0);
  c_lanes3_pad_one :
  cover property (@(posedge clk) disable iff (rst || flush) taken && pad == 2'd1);
  c_lanes3_pad_two :
  cover property (@(posedge clk) disable iff (rst || flush) taken && pad == 2'd2);
  c_lanes3_held_only :
  cover property (@(posedge clk) disable iff (rst || flush) issue && !scan_fresh);

endmodule

// Tile lines split at a 4 KB page on the 512-bit read bus
module rsl_cover_lanes3_fetch #(
    parameter int RD_DATA_W = 256
) (
    input logic       clk,
    input logic       rst,
    input logic       split_reg,
    input logic       m_req_valid,
    input logic       m_req_ready,
    input logic [3:0] m_req_beat,
    input logic [3:0] tile_len
);

  // Keep the points out of the two-lane builds, whose report would list them as missed
  if (RD_DATA_W == 512) begin : g_wide
    c_lanes3_read_4k_split :
    cover property (@(posedge clk) disable iff (rst)
        m_req_valid && m_req_ready && split_reg && m_req_beat != 4'd0);
    c_lanes3_tile_line_split :
    cover property (@(posedge clk) disable iff (rst)
        m_req_valid && m_req_ready && split_reg && m_req_beat != 4'd0 && tile_len == 4'd15);
  end

endmodule

// Bind the three-lane modules, which exist only at NUM_LANES = 3
bind rsl_dct_luma rsl_cover_lanes3_dct u_rsl_cover_lanes3_dct (
    .clk      (clk),
    .clear    (clear),
    .col_valid(col_valid),
    .col_right(col_right),
    .col      (col_reg)
);

bind rsl_sbuf_wr3 rsl_cover_lanes3_fill u_rsl_cover_lanes3_fill (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .cfg_chroma444(cfg_chroma444),
    .wr_valid     (wr_valid),
    .skid_valid   (skid_valid),
    .luma_clash   (luma_clash),
    .release_valid(release_valid)
);

bind rsl_sbuf_rd3 rsl_cover_lanes3_read u_rsl_cover_lanes3_read (
    .clk       (clk),
    .rst       (rst),
    .flush     (flush),
    .issue     (issue),
    .scan_fresh(scan_fresh),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .pad       (m_tag[CORE_SCAN_PAD_LSB+:2])
);

bind rsl_fetch_walk rsl_cover_lanes3_fetch #(
    .RD_DATA_W(RD_DATA_W)
) u_rsl_cover_lanes3_fetch (
    .clk        (clk),
    .rst        (rst),
    .split_reg  (split_reg),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_beat (m_req_beat),
    .tile_len   (tile_len)
);
