rtl/rsl_fifo.v
rtl/rsl_skid.v
rtl/rsl_spram_tile.v
rtl/rsl_spram.v
rtl/rsl_clkgate.v
rtl/rsl_rs_rom.v
rtl/rsl_rw_rom.v
rtl/rsl_qpre.v
rtl/rsl_qmul.v
rtl/rsl_tokenize.v
rtl/rsl_chain.v
rtl/rsl_code.v
rtl/rsl_scan_pos.v
rtl/rsl_scan_raster.v
rtl/rsl_scan_rot.v
rtl/rsl_scan_odd_bank.v
rtl/rsl_scan_odd_row.v
rtl/rsl_scan.v
rtl/rsl_scan_word.v
rtl/rsl_csr_check.v
rtl/rsl_csr_proxy.v
rtl/rsl_csr_regs.v
rtl/rsl_csr_queue.v
rtl/rsl_csr_frame.v
rtl/rsl_csr_result.v
rtl/rsl_csr.v
rtl/rsl_fetch_walk.v
rtl/rsl_fetch_seq.v
rtl/rsl_fetch_rd.v
rtl/rsl_fetch_ring.v
rtl/rsl_fetch_fmt.v
rtl/rsl_fetch_alpha.v
rtl/rsl_fetch.v
rtl/rsl_proxy_mean.v
rtl/rsl_proxy_plane.v
rtl/rsl_proxy_drain.v
rtl/rsl_proxy.v
rtl/rsl_dct_row.v
rtl/rsl_dct_col.v
rtl/rsl_dct_lane.v
rtl/rsl_dct_feed.v
rtl/rsl_dct_luma.v
rtl/rsl_dct.v
rtl/rsl_sbuf_bank.v
rtl/rsl_sbuf_bank3.v
rtl/rsl_sbuf_wr.v
rtl/rsl_sbuf_lane.v
rtl/rsl_sbuf_wr3.v
rtl/rsl_sbuf_rd.v
rtl/rsl_sbuf_rd3.v
rtl/rsl_sbuf_ahead.v
rtl/rsl_sbuf.v
rtl/rsl_rcount_counter.v
rtl/rsl_rcount.v
rtl/rsl_qsearch.v
rtl/rsl_quant.v
rtl/rsl_ent_word.v
rtl/rsl_ent_pack.v
rtl/rsl_ent.v
rtl/rsl_alpha_token.v
rtl/rsl_alpha_chain.v
rtl/rsl_alpha_code.v
rtl/rsl_alpha_pack.v
rtl/rsl_alpha_word.v
rtl/rsl_alpha_buf.v
rtl/rsl_alpha.v
rtl/rsl_pack_wr.v
rtl/rsl_pack.v
rtl/rsl_pwr.v
rtl/rsl_venc.v
