// Top-level testbench package

package tb_pkg;

  // Memory and model glue in C
  import "DPI-C" function void tb_setup(
    input int seed,
    input int max_width,
    input int max_slice_mbs,
    input int stat
  );
  import "DPI-C" function void tb_setup_lanes(input int lanes);
  import "DPI-C" function int tb_job_create(
    input int width,
    input int height,
    input int chroma444,
    input int bit_depth,
    input int slice_mbs
  );
  import "DPI-C" function int tb_job_picture(
    input int id,
    input string kind,
    input string path,
    input int seed
  );
  import "DPI-C" function int tb_job_alpha(
    input int id,
    input string kind,
    input int seed,
    input int pad_units
  );
  import "DPI-C" function void tb_job_fields(
    input int id,
    input int interlaced,
    input int bottom_first
  );
  import "DPI-C" function void tb_job_canary(input int id);
  import "DPI-C" function void tb_mem_next(input longint address);
  import "DPI-C" function void tb_job_place(
    input int id,
    input int plane,
    input int stride,
    input int offset
  );
  import "DPI-C" function int tb_field_geometry(
    input int width,
    input int height,
    input int slice_mbs,
    input int field_mode,
    input int which
  );
  import "DPI-C" function int tb_header_data_offset(
    input int width,
    input int height,
    input int slice_mbs,
    input int interlaced
  );
  import "DPI-C" function int tb_job_mbs(input int id);
  import "DPI-C" function void tb_job_buffers(
    input int id,
    input int target,
    input int out_size
  );
  import "DPI-C" function void tb_job_set_matrix(
    input int id,
    input int chroma,
    input int entry,
    input int value
  );
  import "DPI-C" function int tb_job_matrix_word(
    input int id,
    input int chroma,
    input int word
  );
  import "DPI-C" function longint tb_job_addr(
    input int id,
    input int which
  );
  import "DPI-C" function int tb_job_stride(
    input int id,
    input int chroma
  );
  import "DPI-C" function int tb_job_param(
    input int id,
    input int which
  );
  import "DPI-C" function int tb_data_offset(
    input int width,
    input int height,
    input int slice_mbs
  );
  import "DPI-C" function int tb_num_slices(
    input int width,
    input int height,
    input int slice_mbs
  );
  import "DPI-C" function int tb_job_data_offset(input int id);
  import "DPI-C" function int tb_job_num_slices(input int id);
  import "DPI-C" function int tb_job_blocks(input int id);
  import "DPI-C" function int tb_job_read_beats(input int id);
  import "DPI-C" function int tb_job_model_bytes(input int id);
  import "DPI-C" function int tb_job_alpha_beats(input int id);
  import "DPI-C" function void tb_job_submitted(input int id);
  import "DPI-C" function void tb_job_free(input int id);
  import "DPI-C" function int tb_job_check(
    input int id,
    input int tag,
    input int result,
    input int result_bytes,
    input int expect_code,
    input int middle_rate
  );
  import "DPI-C" function int tb_last_overruns();
  import "DPI-C" function int tb_last_frame_bytes();
  import "DPI-C" function int tb_last_smaller_fit();
  import "DPI-C" function int tb_last_alpha_max();
  import "DPI-C" function int tb_last_slice_max();
  import "DPI-C" function int tb_last_alpha_over();
  import "DPI-C" function int tb_last_scale64();
  import "DPI-C" function int tb_last_narrow_mbs();
  import "DPI-C" function void tb_fill_summary();
  // Model sizes, budgets and written scales of the slices of a job
  import "DPI-C" function int tb_job_slice_size(
    input int id,
    input int slice,
    input int scale
  );
  import "DPI-C" function longint tb_job_slice_budget(
    input int id,
    input int slice
  );
  import "DPI-C" function int tb_job_slice_scale(
    input int id,
    input int slice
  );
  // Quarter-resolution proxy of a job
  import "DPI-C" function int tb_job_proxy(
    input int id,
    input int enable,
    input int pad_units
  );
  import "DPI-C" function void tb_job_proxy_move(
    input int id,
    input int plane,
    input int stride,
    input int offset
  );
  import "DPI-C" function void tb_job_proxy_buffers(
    input int id,
    input int target,
    input int out_size
  );
  import "DPI-C" function int tb_job_proxy_check(
    input int id,
    input int tag,
    input int result,
    input int result_bytes,
    input int result_proxy_bytes,
    input int expect_code,
    input int expect_pass,
    input int middle_rate,
    output int expect_bytes,
    output int expect_proxy_bytes
  );
  import "DPI-C" function real tb_job_proxy_psnr(
    input int id,
    input int plane
  );
  import "DPI-C" function void tb_job_proxy_place(
    input int id,
    input int plane,
    input int page_offset
  );
  import "DPI-C" function int tb_job_proxy_model_bytes(input int id);
  import "DPI-C" function int tb_job_proxy_blocks(input int id);
  import "DPI-C" function int tb_job_proxy_read_beats(input int id);
  import "DPI-C" function int tb_proxy_plane_of(input longint addr);
  import "DPI-C" function int tb_proxy_geometry(
    input int width,
    input int height,
    input int slice_mbs,
    input int field_mode,
    input int which
  );
  import "DPI-C" function void tb_mem_read(
    input longint addr,
    input int bytes,
    output bit [511:0] data
  );
  import "DPI-C" function int tb_mem_write(
    input longint addr,
    input int bytes,
    input bit [255:0] data,
    input bit [31:0] strobe
  );

  `include "tb_axil_driver.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"

endpackage
