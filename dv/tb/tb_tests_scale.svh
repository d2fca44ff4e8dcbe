// Top-level tests of the smallest fitting scale

  // Run a scale test by name; found stays clear for any other name
  task run_scale(string name, output bit found);
    found = 1'b1;
    case (name)
      "scale_smallest": test_scale_smallest(1'b1);
      "scale_smallest_422": test_scale_smallest(1'b0);
      "scale_smallest_sweep": test_scale_smallest_sweep();
      default: found = 1'b0;
    endcase
  endtask

  // Model sizes of a slice at scales 1 to 64; entry 0 is unused
  function void slice_sizes(int id, int slice, output int sizes[65]);
    sizes[0] = 0;
    for (int s = 1; s <= 64; s++) sizes[s] = tb_job_slice_size(id, slice, s);
  endfunction

  // Smallest scale whose size fits the budget, or 64 when none does
  function int smallest_fit(int sizes[65], longint budget);
    for (int s = 1; s <= 64; s++) begin
      if (longint'(sizes[s]) <= budget) return s;
    end
    return 64;
  endfunction

  // Scale of the coarse pass over 8 to 64 and the fine pass over its bracket
  function int two_pass_scale(int sizes[65], longint budget);
    int coarse = 64;
    for (int s = 64; s >= 8; s -= 8) begin
      if (longint'(sizes[s]) <= budget) coarse = s;
    end
    for (int s = coarse - 7; s <= coarse; s++) begin
      if (longint'(sizes[s]) <= budget) return s;
    end
    return coarse;
  endfunction

  // Compare the scale in every slice header as written with the smallest fitting scale
  function void count_breaks(int id, output int slices, output int breaks, output string first);
    slices = tb_job_num_slices(id);
    breaks = 0;
    first  = "";
    for (int j = 0; j < slices; j++) begin
      int sizes[65];
      longint budget = tb_job_slice_budget(id, j);
      int seen = tb_job_slice_scale(id, j);
      int expected;
      slice_sizes(id, j, sizes);
      expected = smallest_fit(sizes, budget);
      if (seen == expected) continue;
      if (breaks == 0) begin
        first = $sformatf(
            "slice %0d, budget %0d bytes: expected scale %0d (%0d bytes), seen %0d (%0d bytes)",
            j,
            budget,
            expected,
            sizes[expected],
            seen,
            seen >= 1 && seen <= 64 ? sizes[seen] : -1
        );
      end
      breaks++;
    end
  endfunction

  // Code one frame, check it against the model, and count the slices above their smallest fit
  task run_scale_frame(int id, int tag, output int slices, output int breaks, output string first);
    tb_desc d;
    longint unsigned start;
    tb_result_t result;
    bit skip;
    slices = 0;
    breaks = 0;
    first  = "";
    skip_after_hangs(skip);
    if (skip) begin
      tb_job_free(id);
      return;
    end
    last_hang = 1'b0;
    d = job_desc(id, tag);
    $display("[%0d] frame: %s", ctl.cycle, d.describe());
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_desc(d);
    submit(start);
    tb_job_submitted(id);
    wait_result(frame_limit(id), result);

    // Read the slice headers before finish_job frees the job
    if (result.seen && result.word[3:0] == RESULT_OK) count_breaks(id, slices, breaks, first);
    finish_job(id, tag, EXPECT_MODEL, 1'b0, start, result);
    if (last_hang) hangs++;
  endtask

  // A one-slice picture whose smallest fitting scale lies below the two-pass bracket
  task test_scale_smallest(bit chroma444);
    int target = plus_int("target", 0);
    int id;
    int sizes[65];
    longint budget;
    int smallest;
    int chosen;
    int slices;
    int breaks;
    string first;
    if (target == 0) begin
      fail("scale_smallest: no +target");
      return;
    end
    id = case_job("scale_smallest", 16, 16, chroma444, chroma444 ? 12 : 10, 1, target);
    if (id < 0) return;

    // Confirm that the picture and target make a case
    slice_sizes(id, 0, sizes);
    budget = tb_job_slice_budget(id, 0);
    smallest = smallest_fit(sizes, budget);
    chosen = two_pass_scale(sizes, budget);
    $display("  model: budget %0d bytes, smallest fitting scale %0d (%0d bytes), %s %0d (%0d bytes)",
             budget, smallest, sizes[smallest], "two-pass scale", chosen, sizes[chosen]);
    check(smallest < chosen, $sformatf(
          "picture fits at scale %0d, below the two-pass scale %0d", smallest, chosen));

    run_scale_frame(id, 16'h6500, slices, breaks, first);
    if (slices == 0) fail("no coded frame, so no slice header to compare");
    else if (breaks == 0) pass($sformatf("%0d slice at its smallest fitting scale", slices));
    else fail($sformatf("slice above its smallest fitting scale, %s", first));
  endtask

  // Random small pictures, the first slice's budget steered onto a break where the picture has one
  task test_scale_smallest_sweep();
    int pictures = plus_int("pictures", 60);
    int tag = 16'h6600;
    int slices = 0;
    int breaks = 0;
    int steered = 0;
    string first = "";
    for (int n = 0; n < pictures; n++) begin
      bit chroma444 = 1'($urandom_range(1, 0));
      int width = $urandom_range(48, 16);
      int height = 16 * $urandom_range(2, 1);
      int slice_mbs = max_slice_mb >= 2 && $urandom_range(1, 0) == 1 ? 2 : 1;
      int id = tb_job_create(width, height, int'(chroma444), chroma444 ? 12 : 10, slice_mbs);
      int sizes[65];
      int candidates[$];
      int budget;
      int frame_slices;
      int frame_breaks;
      string frame_first;
      void'(tb_job_picture(id, "lownoise", "", seed * 1000 + n));

      // Collect the budgets at which the two passes miss a smaller fitting scale
      slice_sizes(id, 0, sizes);
      for (int s = 1; s <= 64; s++) begin
        if (smallest_fit(sizes, sizes[s]) < two_pass_scale(sizes, sizes[s]))
          candidates.push_back(sizes[s]);
      end
      if (candidates.size() != 0) begin
        budget = candidates[$urandom_range(candidates.size() - 1, 0)];
        steered++;
      end else begin
        budget = sizes[$urandom_range(64, 1)];
      end

      // Give the first slice that budget as the base budget b
      tb_job_buffers(id, tb_job_data_offset(id) + budget * tb_job_num_slices(id),
                     int'(max_frame_bytes(id, width, height, chroma444)));
      run_scale_frame(id, tag++, frame_slices, frame_breaks, frame_first);
      if (frame_breaks != 0) begin
        $display("  picture %0d: %0d of %0d slices above the smallest fitting scale, first %s", n,
                 frame_breaks, frame_slices, frame_first);
        if (breaks == 0) first = $sformatf("picture %0d %s", n, frame_first);
      end
      slices += frame_slices;
      breaks += frame_breaks;
    end
    $display("  sweep: %0d pictures, %0d steered onto a break, %0d slices, %0d above %s", pictures,
             steered, slices, breaks, "the smallest fitting scale");
    if (breaks == 0) pass($sformatf("all %0d slices at their smallest fitting scale", slices));
    else fail($sformatf("%0d of %0d slices above the smallest fitting scale, first in %s", breaks,
                        slices, first));
  endtask
