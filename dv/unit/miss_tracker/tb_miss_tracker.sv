// Unit testbench of the miss tracker at full size and at a reduced size.
module tb_miss_tracker;

  // The reduced tracker fills with fewer misses, so the pending head meets
  // every entry state far more often than at full size.
  bit          full_done;
  int unsigned full_passed;
  int unsigned full_failed;
  bit          small_done;
  int unsigned small_passed;
  int unsigned small_failed;
  bit          directed_done;
  int unsigned directed_passed;
  int unsigned directed_failed;

  tb_miss_tracker_env #(
      .NUM_BANKS    (4),
      .ENTRIES      (32),
      .PENDING_DEPTH(32),
      .RUN_CYCLES   (100000)
  ) u_full (
      .o_done  (full_done),
      .o_passed(full_passed),
      .o_failed(full_failed)
  );

  tb_miss_tracker_env #(
      .NUM_BANKS    (2),
      .ENTRIES      (4),
      .PENDING_DEPTH(8),
      .RUN_CYCLES   (100000)
  ) u_small (
      .o_done  (small_done),
      .o_passed(small_passed),
      .o_failed(small_failed)
  );

  tb_miss_tracker_directed #(
      .NUM_BANKS    (2),
      .ENTRIES      (4),
      .PENDING_DEPTH(8)
  ) u_directed (
      .o_done  (directed_done),
      .o_passed(directed_passed),
      .o_failed(directed_failed)
  );

  initial begin
    wait (full_done && small_done && directed_done);
    $display("miss_tracker: %0d passed, %0d failed", full_passed + small_passed + directed_passed,
             full_failed + small_failed + directed_failed);
    $finish;
  end

endmodule
