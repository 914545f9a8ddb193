// Reset check of a netlist of hs_tlb: from unknown state, reset leaves every control output known.
module tb_reset_x;
  import hs_pkg::*;

  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned AFTER_CYCLES = 50;

  `include "tb_top_nets.svh"

  hs_tlb dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lookup_valid(lookup_valid),
      .o_lookup_ready(lookup_ready),
      .i_lookup      (lookup),
      .o_answer_valid(answer_valid),
      .o_answer      (answer),
      .i_fence_valid (fence_valid),
      .i_fence       (fence),
      .o_fence_done  (fence_done),
      .i_xc_enable   (xc_enable),
      .o_xc_req_valid(xc_req_valid_out),
      .o_xc_req      (xc_req_out),
      .i_xc_ack_valid(xc_ack_valid_in),
      .i_xc_ack      (xc_ack_in),
      .i_xc_req_valid(xc_req_valid_in),
      .i_xc_req      (xc_req_in),
      .o_xc_ack_valid(xc_ack_valid_out),
      .o_xc_ack      (xc_ack_out),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CONTROL OUTPUTS
  logic [2*NUM_PORTS+NUM_CORES+4-1:0] control;
  assign control = {
    lookup_ready,
    answer_valid,
    fence_done,
    xc_req_valid_out,
    xc_ack_valid_out,
    axi_arvalid,
    axi_rready
  };

  int unsigned passed;
  int unsigned failed;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", message);
    end
  endtask

  // STIMULUS
  // Every valid is low and every data input unknown, so that only the reset
  // can make the outputs known.
  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    lookup_valid = '0;
    lookup = 'x;
    fence_valid = '0;
    fence = 'x;
    xc_enable = 1'b1;
    xc_ack_valid_in = 1'b0;
    xc_ack_in = 'x;
    xc_req_valid_in = 1'b0;
    xc_req_in = 'x;
    axi_arready = 1'b1;
    axi_rvalid = 1'b0;
    axi_rid = 'x;
    axi_rdata = 'x;
    axi_rresp = 'x;
    axi_rlast = 'x;

    // In reset, from the first sampled edge on
    @(posedge clk);
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check(control === '0, $sformatf(
            "reset cycle %0d: control outputs %b, not all low", cycle, control));
    end

    // After reset
    rst_n = 1'b1;
    for (int cycle = 0; cycle < AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      check(!$isunknown(control), $sformatf(
            "cycle %0d after reset: control outputs %b, not all known", cycle, control));
    end
    check(lookup_ready === '1, $sformatf(
          "lookup ready %b, not high on every port after reset", lookup_ready));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
