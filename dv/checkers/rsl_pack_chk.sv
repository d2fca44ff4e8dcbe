// rsl_pack checker

module rsl_pack_chk (
    input logic         clk,
    input logic         rst,
    input logic         flush,
    input logic         frame_start,
    input logic [ 17:0] cfg_num_slices,
    input logic         cfg_interlaced,
    input logic         cfg_bottom_first,
    input logic [ 17:0] cfg_first_slices,
    input logic [  3:0] state_reg,
    input logic         s_info_valid,
    input logic         s_info_ready,
    input logic [ 95:0] s_info_data,
    input logic         s_word_valid,
    input logic         s_word_ready,
    input logic [  5:0] s_word_bytes,
    input logic         s_word_last,
    input logic [ 17:0] s_word_slice,
    input logic         s_alpha_valid,
    input logic         s_alpha_ready,
    input logic [255:0] s_alpha_data,
    input logic [  5:0] s_alpha_bytes,
    input logic         s_alpha_last,
    input logic [ 17:0] s_alpha_slice,
    input logic         alpha_reg,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_wlast,
    input logic         frame_done,
    input logic         overflow,
    input logic         chunk_valid,
    input logic [255:0] chunk_masked
);

  int info_count;
  int word_slice_expected;
  int coded_bytes;
  int counted_bytes[$];
  int alpha_slice_expected;
  int alpha_bytes;
  int alpha_counted[$];

  // Alpha words are offered like the coder's words and taken only in a frame with alpha
  a_alpha_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_alpha_valid && !s_alpha_ready |=> s_alpha_valid && $stable(
      s_alpha_data
  ) && $stable(
      s_alpha_bytes
  ) && $stable(
      s_alpha_last
  ) && $stable(
      s_alpha_slice
  ));
  a_alpha_word_bytes :
  assert property (@(posedge clk) disable iff (rst || flush)
      s_alpha_valid |-> s_alpha_bytes != 6'd0 && s_alpha_bytes <= 6'd32);
  a_alpha_ready :
  assert property (@(posedge clk) disable iff (rst) s_alpha_ready |-> s_alpha_valid && alpha_reg);

  // A progressive frame has no field split, and each field of an interlaced one has a slice
  a_progressive_split :
  assert property (@(posedge clk) disable iff (rst)
      frame_start && !cfg_interlaced |-> !cfg_bottom_first && cfg_first_slices == '0);
  a_interlaced_split :
  assert property (@(posedge clk) disable iff (rst)
      frame_start && cfg_interlaced |-> cfg_first_slices != '0 && cfg_first_slices < cfg_num_slices);

  // The frame header is written last, from the field configuration that the frame started with
  a_fields_held :
  assert property (@(posedge clk) disable iff (rst || flush)
      !frame_start && state_reg != 4'd0 |-> $stable(
      cfg_interlaced
  ) && $stable(
      cfg_bottom_first
  ) && $stable(
      cfg_first_slices
  ));

  // The merge shifter is isolated while no chunk is offered
  a_chunk_isolated :
  assert property (@(posedge clk) !chunk_valid |-> chunk_masked == '0);

  // AXI write requests hold until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ));

  // Bursts of at most 16 beats inside one 4 KB page
  a_aw_len :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + 13'd32 * ({5'd0, m_axi_awlen} + 13'd1)) <= 13'd4096 ||
      ({1'b0, m_axi_awaddr[11:0]} + 13'd16 * ({5'd0, m_axi_awlen} + 13'd1)) <= 13'd4096);

  // Every slice arrives once, in order, and is coded to its counted size
  always @(posedge clk) begin
    if (rst || flush || frame_start) begin
      info_count          <= 0;
      word_slice_expected <= 0;
      coded_bytes         <= 0;
      counted_bytes.delete();
      alpha_slice_expected <= 0;
      alpha_bytes          <= 0;
      alpha_counted.delete();
    end else begin
      if (s_info_valid && s_info_ready) begin
        a_info_order :
        assert (int'(s_info_data[17:0]) == info_count)
        else $error("slice information %0d arrived, expected %0d", s_info_data[17:0], info_count);
        a_info_count : assert (info_count < int'(cfg_num_slices));
        info_count <= info_count + 1;
        counted_bytes.push_back(int'(s_info_data[40:25]) + int'(s_info_data[56:41]));
        alpha_counted.push_back(int'(s_info_data[88:75]));
        a_info_size :
        assert (int'(s_info_data[72:57]) == (alpha_reg ? 6 : 4) + int'(s_info_data[40:25]) +
            int'(s_info_data[56:41]) + int'(s_info_data[88:75]))
        else
          $error(
              "slice %0d of %0d bytes, its parts add up differently",
              s_info_data[17:0],
              s_info_data[72:57]
          );
        a_info_alpha :
        assert (alpha_reg ? s_info_data[88:75] != '0 : s_info_data[88:75] == '0)
        else
          $error(
              "slice %0d has %0d alpha bytes, alpha flag %0d",
              s_info_data[17:0],
              s_info_data[88:75],
              alpha_reg
          );
      end
      if (s_word_valid && s_word_ready) begin
        a_word_order :
        assert (int'(s_word_slice) == word_slice_expected)
        else $error("coder words of slice %0d, expected %0d", s_word_slice, word_slice_expected);
        if (s_word_last) begin
          if (counted_bytes.size() != 0) begin
            a_coded_size :
            assert (coded_bytes + int'(s_word_bytes) == counted_bytes[0])
            else
              $error(
                  "slice %0d coded to %0d bytes, counted %0d",
                  s_word_slice,
                  coded_bytes + int'(s_word_bytes),
                  counted_bytes[0]
              );
            void'(counted_bytes.pop_front());
          end
          coded_bytes         <= 0;
          word_slice_expected <= word_slice_expected + 1;
        end else begin
          a_full_word : assert (s_word_bytes == 6'd32);
          coded_bytes <= coded_bytes + int'(s_word_bytes);
        end
      end
      if (s_alpha_valid && s_alpha_ready) begin
        a_alpha_order :
        assert (int'(s_alpha_slice) == alpha_slice_expected)
        else $error("alpha words of slice %0d, expected %0d", s_alpha_slice, alpha_slice_expected);
        a_alpha_after_chroma :
        assert (word_slice_expected == int'(s_alpha_slice) + 1)
        else
          $error(
              "alpha word of slice %0d taken with the coder words at slice %0d",
              s_alpha_slice,
              word_slice_expected
          );
        if (s_alpha_last) begin
          if (alpha_counted.size() != 0) begin
            a_alpha_size :
            assert (alpha_bytes + int'(s_alpha_bytes) == alpha_counted[0])
            else
              $error(
                  "slice %0d has %0d alpha bytes, its information says %0d",
                  s_alpha_slice,
                  alpha_bytes + int'(s_alpha_bytes),
                  alpha_counted[0]
              );
            void'(alpha_counted.pop_front());
          end
          alpha_bytes          <= 0;
          alpha_slice_expected <= alpha_slice_expected + 1;
        end else begin
          a_alpha_full_word : assert (s_alpha_bytes == 6'd32);
          alpha_bytes <= alpha_bytes + int'(s_alpha_bytes);
        end
      end
    end
  end

  // No write VALID while in reset, also in its first cycle
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_axi_awvalid && !m_axi_wvalid);

  // A frame completes only with every slice
  a_done_complete :
  assert property (@(posedge clk) disable iff (rst || flush)
      frame_done |-> info_count == int'(cfg_num_slices))
  else $error("frame done after %0d of %0d slices", info_count, cfg_num_slices);
  a_done_alpha :
  assert property (@(posedge clk) disable iff (rst || flush)
      frame_done && alpha_reg |-> alpha_slice_expected == int'(cfg_num_slices))
  else
    $error("frame done after the alpha of %0d of %0d slices", alpha_slice_expected, cfg_num_slices);

endmodule

bind rsl_pack rsl_pack_chk u_rsl_pack_chk (.*);
