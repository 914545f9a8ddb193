// Unit testbench top of the L2 bank and the response network.
module tb_l2_bank;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic small_done;
  logic full_done;
  logic net_done;
  logic sweep_done;
  logic fault_done;
  int   small_passed;
  int   small_failed;
  int   full_passed;
  int   full_failed;
  int   net_passed;
  int   net_failed;
  int   sweep_passed;
  int   sweep_failed;
  int   fault_passed;
  int   fault_failed;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ENVIRONMENTS
  // A small bank evicts and sweeps often, the full-size one runs the real
  // set count and macro word.
  tb_l2_bank_env #(
    .NAME      ("small"),
    .SETS      (8),
    .SUPERPAGES(4),
    .MISS_DEPTH(3),
    .HISTORY   (3),
    .CYCLES    (30000)
  ) u_small (
    .i_clk   (clk),
    .o_done  (small_done),
    .o_passed(small_passed),
    .o_failed(small_failed)
  );

  tb_l2_bank_env #(
    .NAME      ("full"),
    .SETS      (hs_pkg::L2_SETS),
    .SUPERPAGES(hs_pkg::L2_SUPERPAGES),
    .MISS_DEPTH(hs_pkg::BANK_MISS_DEPTH),
    .CYCLES    (30000)
  ) u_full (
    .i_clk   (clk),
    .o_done  (full_done),
    .o_passed(full_passed),
    .o_failed(full_failed)
  );

  tb_resp_net_env #(
    .CYCLES(5000)
  ) u_net (
    .i_clk   (clk),
    .o_done  (net_done),
    .o_passed(net_passed),
    .o_failed(net_failed)
  );

  tb_l2_bank_sweep #(
    .NAME("sweep"),
    .SETS(hs_pkg::L2_SETS)
  ) u_sweep (
    .i_clk   (clk),
    .o_done  (sweep_done),
    .o_passed(sweep_passed),
    .o_failed(sweep_failed)
  );

  tb_l2_bank_fault #(
    .NAME("fault"),
    .SETS(8)
  ) u_fault (
    .i_clk   (clk),
    .o_done  (fault_done),
    .o_passed(fault_passed),
    .o_failed(fault_failed)
  );

  // END AND WATCHDOG
  initial begin
    cycles = 0;
    while (!((small_done === 1'b1) && (full_done === 1'b1) && (net_done === 1'b1)
        && (sweep_done === 1'b1) && (fault_done === 1'b1))) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "tb_l2_bank: watchdog after %0d cycles", cycles);
      end
    end
    repeat (2) @(posedge clk);
    $display("l2_bank: %0d passed, %0d failed",
             small_passed + full_passed + net_passed + sweep_passed + fault_passed,
             small_failed + full_failed + net_failed + sweep_failed + fault_failed);
    if (small_failed + full_failed + net_failed + sweep_failed + fault_failed != 0) begin
      $error("tb_l2_bank: checks failed");
    end
    $finish;
  end

endmodule
